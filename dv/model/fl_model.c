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

/* ==========================================================================
 * Types
 * ========================================================================== */

typedef struct {
  uint32_t  len;
  uint8_t   kind;
  uint8_t   fate;
  uint8_t   excused;
  int       delim_id;
  long long offered_at;
} fl_pkt_t;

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
};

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
static uint8_t      *g_lost;
static int           g_old_session[FL_MAX_CARDS][FL_MAX_CARDS];
static uint8_t       g_seq_lost[FL_MAX_FICS][FL_MAX_FICS][FL_SEQ_SPACE / 8];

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
  memset(g_seq_lost, 0, sizeof g_seq_lost);
  memset(g_seq_newest, 0xFF, sizeof g_seq_newest);
  g_seq_seen = (long long *)malloc((size_t)FL_MAX_FICS * FL_MAX_FICS * FL_SEQ_SPACE * sizeof *g_seq_seen);
  memset(g_seq_seen, 0xFF, (size_t)FL_MAX_FICS * FL_MAX_FICS * FL_SEQ_SPACE * sizeof *g_seq_seen);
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
  p->delim_id   = 0;
  p->offered_at = now;
  fl_count_add(fic, FL_CNT_OFFERED, cls, 1);
  if (kind == FL_KIND_RUNT) fl_count_add(fic, FL_CNT_RUNTS, 0, 1);
  if (kind == FL_KIND_OVERSIZE) fl_count_add(fic, FL_CNT_OVERSIZE, 0, 1);
  return (int)f->npkt++;
}

/* ==========================================================================
 * Fates
 * ========================================================================== */

static int fl_lenient(const fl_flow_t *f, long long n) {
  return f->pkt[n].excused;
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
    if (f->ambiguous || fl_lenient(f, n)) {
      p->fate = FL_FATE_AMBIGUOUS;
      fl_count_add(g_fic_of[f->src], FL_CNT_ADM_AMBIGUOUS, f->cls, 1);
      fl_count_add(g_fic_of[f->dst], FL_CNT_REMOVED_AMBIG, 0, 1);
    } else {
      p->fate = FL_FATE_ADMISSION;
      fl_count_add(g_fic_of[f->src], FL_CNT_ADM_DEFINITE, f->cls, 1);
    }
  }
}

static void fl_cell_touch(fl_cellrec_t *c, long long n) {
  int i;
  if (c->old_session && n >= 0) c->flow->pkt[n].excused = 1;
  for (i = 0; i < c->ntouch; i++)
    if (c->touch[i] == n) return;
  if (c->ntouch < FL_MAX_TOUCH) c->touch[c->ntouch++] = n;
  if (c->lost && n >= 0) fl_remove(c->flow, n, "a lost cell carried its bytes");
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
  if (f->pkt[n].fate == FL_FATE_RESET)
    fl_error("flow %d>%d p%d c%d packet %lld was held in its source at a reset and still sent", f->src, f->dst,
             f->port, f->cls, n);
  if (f->pkt[n].fate == FL_FATE_OFFERED) f->pkt[n].fate = FL_FATE_SEEN;
  if (c) {
    int i;
    f->patch       = NULL;
    c->awaiting_id = 0;
    for (i = 0; i < c->ntouch; i++)
      if (c->touch[i] == FL_PENDING_ID) {
        c->touch[i] = -3;
        fl_cell_touch(c, n);
      }
    fl_cell_release(c);
  }
  fl_check_record(f);
}

/* ==========================================================================
 * Cell stream walk
 * ========================================================================== */

static void fl_walk_gap(fl_flow_t *f, int counted) {
  if (counted) fl_count_add(g_fic_of[f->src], FL_CNT_GAPS, 0, 1);
  if (f->cur_n >= 0 && (f->rem > 0 || f->cur_pending)) {
    fl_pkt_t *p = &f->pkt[f->cur_n];
    if (p->fate != FL_FATE_DELIVERED && p->fate != FL_FATE_REMOVED && p->fate != FL_FATE_RESET) {
      p->fate = FL_FATE_AMBIGUOUS;
      fl_count_add(g_fic_of[f->dst], FL_CNT_REMOVED_AMBIG, 0, 1);
    }
  }
  if (f->patch) {
    fl_cellrec_t *c = f->patch;
    f->patch        = NULL;
    c->awaiting_id  = 0;
    fl_cell_release(c);
  }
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
    /* Void payload is not trusted, so the walk restarts after it */
    if (f->synced && f->cur_n >= 0 && f->rem > 0 && !f->cur_pending) {
      fl_cell_touch(c, f->cur_n);
      fl_remove(f, f->cur_n, "a void cell carried its bytes");
    }
    fl_walk_gap(f, 0);
    c->walked = 1;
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
 * Holes no cell names
 * ========================================================================== */

static int fl_seq_bit(int src, int dst, int seq, int set) {
  int      sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  uint8_t *byte;
  int      was;
  if (sf < 0 || df < 0) return 0;
  seq &= FL_SEQ_SPACE - 1;
  byte = &g_seq_lost[sf][df][seq >> 3];
  was  = (*byte >> (seq & 7)) & 1;
  if (set > 0) *byte |= (uint8_t)(1u << (seq & 7));
  if (set == 0) *byte &= (uint8_t)~(1u << (seq & 7));
  return was;
}

/* Every packet of the source toward dst that reassembly may hold open */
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

/* The flow of a lost cell is named by the cell after it. When that one is
   lost too the egress removes the open packet of every flow of the source,
   so those packets may go either way. A control cell may still name the
   hole, which the model does not follow. */
static void fl_seq_loss(int src, int dst, int seq) {
  int before = fl_seq_bit(src, dst, seq - 1, -1);
  int after  = fl_seq_bit(src, dst, seq + 1, -1);
  fl_seq_bit(src, dst, seq, 1);
  if (before || after) fl_excuse_source(src, dst);
}

/* A sequence number lost with no whole cell behind it, such as a cell cut
   off on a link that went down */
void fl_model_seq_lost(int src_card, int dst_card, int seq) { fl_seq_loss(src_card, dst_card, seq); }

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
    if (*fl_seen_slot(sf, df, seq) != u) fl_seq_loss(src, dst, seq);
  }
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
  fl_seq_bit(src, dst, c->seq, 0);
  if (!c->old_session) fl_seq_seen(src, dst, c->seq);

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
  fl_count_add(c->dst_fic, FL_CNT_LOST_DATA, reason, 1);
  fl_seq_loss(c->flow->src, c->flow->dst, c->seq);
  for (i = 0; i < c->ntouch; i++)
    if (c->touch[i] >= 0) fl_remove(c->flow, c->touch[i], "a lost cell carried its bytes");
  fl_cell_release(c);
}

void fl_model_cell_out(int id) {
  fl_cellrec_t *c;
  if (id <= 0 || id >= g_ncells || !(c = g_cells[id])) return;
  c->done = 1;
  fl_cell_release(c);
}

void fl_model_tick(long long now) {
  int i, j = 0;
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
  int key, peer;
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
    }
    if (!f || f->src != card) continue;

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
      if (fate == FL_FATE_SEEN) count++;
      if (fate == FL_FATE_OFFERED) unsent[g_fic_of[f->src] & 7][f->cls]++;
    }
  }

  /* Packets no cell carried may be admission drops the design has counted
     beyond those the model already knows */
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
  long long room[FL_MAX_FICS][8];
  int       fic, cls;
  for (fic = 0; fic < FL_MAX_FICS; fic++)
    for (cls = 0; cls < 8; cls++)
      room[fic][cls] = g_adm_reported[fic][cls] - g_counts[fic][FL_CNT_ADM_DEFINITE][cls];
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

      if (drained && p->fate == FL_FATE_OFFERED && fl_unnamed_tail(f, i)) {
        p->fate = FL_FATE_AMBIGUOUS;
        fl_count_add(g_fic_of[f->src], FL_CNT_ADM_AMBIGUOUS, f->cls, 1);
        fl_count_add(g_fic_of[f->dst], FL_CNT_REMOVED_AMBIG, 0, 1);
        continue;
      }
      if (drained && p->fate == FL_FATE_OFFERED && g_adm_known[g_fic_of[f->src] & 7] &&
          room[g_fic_of[f->src] & 7][f->cls] > 0) {
        room[g_fic_of[f->src] & 7][f->cls]--;
        p->fate = FL_FATE_ADMISSION;
        fl_count_add(g_fic_of[f->src], FL_CNT_ADM_DEFINITE, f->cls, 1);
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
    g_counts[fic][FL_CNT_REMOVED][0]        = 0;
    g_counts[fic][FL_CNT_REMOVED_UNSEEN][0] = 0;
    g_counts[fic][FL_CNT_REMOVED_MAYBE][0]  = 0;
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

int fl_model_errors(void) { return g_errors; }

void fl_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

const char *fl_model_first_error(void) { return g_first_error; }
