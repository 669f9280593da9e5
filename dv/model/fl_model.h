/* ============================================================================
 * fl_model.h : transaction-level reference model of the FIC
 * ============================================================================ */

#ifndef FL_MODEL_H
#define FL_MODEL_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Packet kinds and fates
 * ========================================================================== */

enum fl_kind {
  FL_KIND_NORMAL   = 0,
  FL_KIND_RUNT     = 1,
  FL_KIND_OVERSIZE = 2
};

enum fl_fate {
  FL_FATE_OFFERED   = 0,
  FL_FATE_SEEN      = 1,
  FL_FATE_DELIVERED = 2,
  FL_FATE_REMOVED   = 3,
  FL_FATE_ADMISSION = 4,
  FL_FATE_AMBIGUOUS = 5,
  FL_FATE_MALFORMED = 6,
  FL_FATE_RESET     = 7
};

/* Admission outcomes the model predicts */
enum fl_adm {
  FL_ADM_ADMIT = 0,
  FL_ADM_MAYBE = 1,
  FL_ADM_DROP  = 2
};

/* Admission settings the testbench writes */
enum fl_setting {
  FL_SET_VOQ_LIMIT  = 0,
  FL_SET_POOL_LIMIT = 1,
  FL_SET_RESERVE    = 2,
  FL_SET_SEAL_WAIT  = 3,
  FL_SET_PAGES      = 4,
  FL_SET_WRITTEN    = 16
};

/* Reasons the fabric gives for a lost cell */
enum fl_loss {
  FL_LOSS_DROP     = 0,
  FL_LOSS_CORRUPT  = 1,
  FL_LOSS_LIFETIME = 2,
  FL_LOSS_LINKDOWN = 3,
  FL_LOSS_UNREACH  = 4
};

/* Per-card counters the model predicts */
enum fl_count {
  FL_CNT_OFFERED        = 0,  /* by source, per class */
  FL_CNT_ADM_DEFINITE   = 1,  /* by source, per class */
  FL_CNT_ADM_AMBIGUOUS  = 2,  /* by source, per class */
  FL_CNT_RUNTS          = 3,  /* by source */
  FL_CNT_OVERSIZE       = 4,  /* by source */
  FL_CNT_REMOVED        = 5,  /* by destination, delimiter seen */
  FL_CNT_REMOVED_AMBIG  = 6,  /* by destination */
  FL_CNT_LOST_DATA      = 7,  /* data cells lost toward the destination */
  FL_CNT_GAPS           = 8,  /* cell count gaps seen at the fabric, by source */
  FL_CNT_PENDING        = 9,  /* by destination */
  FL_CNT_DELIVERED      = 10, /* by destination */
  FL_CNT_REMOVED_UNSEEN = 11, /* removed, delimiter in a lost cell */
  FL_CNT_REMOVED_MAYBE  = 12, /* excused by a reset or a double loss */
  FL_CNT_DELIVERED_CLS  = 13, /* by destination, per class */
  FL_CNT_RESET_LOST     = 14, /* by source, held in it at its reset */
  FL_CNT_RESET_KEPT     = 15, /* by source, in the fabric at its reset */
  FL_CNT_ADM_CERTAIN    = 16, /* by source, per class, dropped at the offer */
  FL_CNT_ADM_MAYBE      = 17, /* by source, per class, uncertain at the offer */
  FL_CNT_ADM_REASON     = 18, /* by source: VOQ, pool, reserve of certain drops */
  FL_CNT_JUMBO_MIDDLE   = 19, /* by destination, cells lost inside a 39-cell packet */
  FL_CNT_LAST           = 20
};

/* ==========================================================================
 * DPI entry points
 * ========================================================================== */

void      fl_model_init(int fics, int gap_wait);
void      fl_model_set_card(int fic, int card);
int       fl_model_offer(int fic, int dst_card, int port, int cls, int len,
                         int kind, long long now);
long long fl_model_word(int src_card, int dst_card, int port, int cls,
                        int number, int index);
int       fl_model_cell_in(int plane, int src_fic, const svBitVecVal *cell,
                           long long now);
void      fl_model_cell_lost(int id, int reason, long long now);
void      fl_model_cell_out(int id, long long now);
void      fl_model_seq_lost(int src_card, int dst_card, int seq);
void      fl_model_seq_cut(const svBitVecVal *cell);
int       fl_model_run_watch(int src, int dst, int first, int count, int keep);
long long fl_model_watch(int i);
void      fl_model_flow_report(int src, int dst);
int       fl_model_deliver(int fic, int port, int src_card, int cls, int len,
                           const unsigned char *data, long long now);
void      fl_model_tick(long long now);
void      fl_model_reset_fic(int fic, long long reset_start);
void      fl_model_session_restart(int src_fic, int dst_fic);
void      fl_model_count_restart(int src_fic, int dst_fic);
void      fl_model_stream_break(int src_fic, int dst_fic);
void      fl_model_flush(void);
int       fl_model_outstanding(void);
void      fl_model_set_adm(int fic, int cls, int count);
void      fl_model_set_limit(int fic, int what, int index, int value, long long now);
int       fl_model_adm_last(void);
int       fl_model_ctrl_in(int src_fic, const svBitVecVal *cell, long long now);
void      fl_model_ctrl_out(int dst_fic, const svBitVecVal *cell, long long now);
void      fl_model_cell_cut(int src_fic, const svBitVecVal *cell);
int       fl_model_finish(int drained);
int       fl_model_count(int fic, int what, int index);
int       fl_model_open_peak(int fic, int port);
long long fl_model_packet_info(int src_card, int dst_card, int port, int cls, int number, int what);
int       fl_model_errors(void);
const char *fl_model_first_error(void);

/* Cell checks shared with the fabric */
int       fl_tb_hcs(const svBitVecVal *cell);
int       fl_tb_crc(const svBitVecVal *cell);
void      fl_tb_cell_seal(svBitVecVal *cell);
void      fl_tb_exit(int code);

#ifdef __cplusplus
}
#endif

#endif
