/* ============================================================================
 * fl_regs.h  Flensburg-FIC register offsets, fields and reset values
 * ============================================================================ */

#ifndef FL_REGS_H
#define FL_REGS_H

/* ----------------------------------------------------------------------------
 * Identification and interrupts
 * ---------------------------------------------------------------------------- */

#define FL_ID                          0x0000u
#define FL_ID_RESET                    0x464C0100u

#define FL_CARD                        0x0004u
#define FL_CARD_MASK                   0x0000007Fu

#define FL_IRQ_STATUS                  0x0010u
#define FL_IRQ_ENABLE                  0x0014u
#define FL_IRQ_MASK                    0x00000FFFu
#define FL_IRQ_RESET                   0x00000000u

#define FL_IRQ_ADM_DROP                (1u << 0)
#define FL_IRQ_MALFORMED               (1u << 1)
#define FL_IRQ_TRUNCATED               (1u << 2)
#define FL_IRQ_CRC                     (1u << 3)
#define FL_IRQ_RESEQ_TIMEOUT           (1u << 4)
#define FL_IRQ_RESEQ_WINDOW            (1u << 5)
#define FL_IRQ_MEM_WR_ERR              (1u << 6)
#define FL_IRQ_MEM_RD_ERR              (1u << 7)
#define FL_IRQ_UNREACH                 (1u << 8)
#define FL_IRQ_ENTRY_DROP              (1u << 9)
#define FL_IRQ_SYNC_LOST               (1u << 10)
#define FL_IRQ_PEER_DOWN               (1u << 11)

/* ----------------------------------------------------------------------------
 * Configuration
 * ---------------------------------------------------------------------------- */

#define FL_ADM_VOQ_LIMIT(c)            (0x0100u + 4u * (c))   /* c = 0 to 7 */
#define FL_ADM_VOQ_LIMIT_MASK          0x0001FFFFu
#define FL_ADM_VOQ_LIMIT_RESET         4096u

#define FL_ADM_POOL_LIMIT(c)           (0x0120u + 4u * (c))   /* c = 0 to 7 */
#define FL_ADM_POOL_LIMIT_MASK         0x0001FFFFu
#define FL_ADM_POOL_LIMIT_RESET        65536u                 /* external pages */
#define FL_ADM_POOL_LIMIT_RESET_REDUCED 4096u

#define FL_ADM_RESERVE                 0x0140u
#define FL_ADM_RESERVE_MASK            0x0001FFFFu
#define FL_ADM_RESERVE_RESET           80u

#define FL_SEAL_WAIT                   0x0144u
#define FL_SEAL_WAIT_MASK              0x0000FFFFu
#define FL_SEAL_WAIT_RESET             32u

#define FL_CTRL_WAIT                   0x0148u
#define FL_CTRL_WAIT_MASK              0x0000FFFFu
#define FL_CTRL_WAIT_RESET             64u

#define FL_REFRESH_INTERVAL            0x014Cu
#define FL_REFRESH_INTERVAL_MASK       0x000FFFFFu
#define FL_REFRESH_INTERVAL_RESET      32768u

#define FL_LINK_MASK                   0x0150u
#define FL_LINK_MASK_MASK              0x000000FFu
#define FL_LINK_MASK_RESET             0x000000FFu

#define FL_REACH_AGING                 0x0154u
#define FL_REACH_AGING_MASK            0x000FFFFFu
#define FL_REACH_AGING_RESET           8192u

#define FL_CELL_LIFETIME               0x0158u
#define FL_CELL_LIFETIME_MASK          0x000FFFFFu
#define FL_CELL_LIFETIME_RESET         4096u

#define FL_HOLE_TIMEOUT                0x015Cu
#define FL_HOLE_TIMEOUT_MASK           0x0000FFFFu
#define FL_HOLE_TIMEOUT_RESET          1024u

#define FL_PORT_RATE(p)                (0x0160u + 4u * (p))   /* p = 0 to 7 */
#define FL_PORT_RATE_MASK              0x00FFFFFFu
#define FL_PORT_RATE_RESET             682667u                /* 50 Gb/s */
#define FL_PORT_RATE_FRACTION_BITS     16u

#define FL_CREDIT_MARGIN               0x0180u
#define FL_CREDIT_MARGIN_MASK          0x0000003Fu
#define FL_CREDIT_MARGIN_RESET         4u                     /* in 1/64 */

#define FL_EGQ_PORT_LIMIT              0x0184u
#define FL_EGQ_PORT_LIMIT_MASK         0x00001FFFu
#define FL_EGQ_PORT_LIMIT_RESET        1024u                  /* egress pages / 4 */
#define FL_EGQ_PORT_LIMIT_RESET_REDUCED 256u

#define FL_EGQ_GLOBAL_LIMIT            0x0188u
#define FL_EGQ_GLOBAL_LIMIT_MASK       0x00001FFFu
#define FL_EGQ_GLOBAL_LIMIT_RESET      3584u                  /* pages - pages / 8 */
#define FL_EGQ_GLOBAL_LIMIT_RESET_REDUCED 896u

#define FL_EGQ_COMPLETE_RESERVE        0x018Cu
#define FL_EGQ_COMPLETE_RESERVE_MASK   0x00001FFFu
#define FL_EGQ_COMPLETE_RESERVE_RESET  256u                   /* egress pages / 16 */
#define FL_EGQ_COMPLETE_RESERVE_RESET_REDUCED 64u

#define FL_ACTIVE_FLOW_LIMIT           0x0190u
#define FL_ACTIVE_FLOW_LIMIT_MASK      0x000007FFu
#define FL_ACTIVE_FLOW_LIMIT_RESET     11u                    /* (pages - pages / 8) / 320 */
#define FL_ACTIVE_FLOW_LIMIT_RESET_REDUCED 2u

#define FL_CLASS_QUANTUM(c)            (0x01A0u + 4u * (c))   /* c = 0 to 5 */
#define FL_CLASS_QUANTUM_MASK          0x0000FFFFu
#define FL_CLASS_QUANTUM_RESET         8u

#define FL_FLOW_QUANTUM                0x01B8u
#define FL_FLOW_QUANTUM_MASK           0x0000FFFFu
#define FL_FLOW_QUANTUM_RESET          9216u

#define FL_ACTIVE_QUANTUM              0x01BCu
#define FL_ACTIVE_QUANTUM_MASK         0x0000FFFFu
#define FL_ACTIVE_QUANTUM_RESET        64u                    /* cells */

/* ----------------------------------------------------------------------------
 * Counters (32 bits, read only, cleared by reset)
 * ---------------------------------------------------------------------------- */

#define FL_RX_PACKETS                  0x1000u
#define FL_RX_MALFORMED                0x1004u
#define FL_RX_TRUNCATED                0x1008u
#define FL_ADM_DROP(c)                 (0x1010u + 4u * (c))   /* c = 0 to 7 */
#define FL_MEM_WR_ERR                  0x1030u
#define FL_MEM_RD_ERR                  0x1034u
#define FL_CRC_DROP(l)                 (0x1040u + 4u * (l))   /* l = 0 to 7 */
#define FL_UNREACH_DROP                0x1060u
#define FL_ENTRY_DROP                  0x1064u
#define FL_RESEQ_WINDOW_DROP           0x1068u
#define FL_RESEQ_TIMEOUT_CELLS         0x106Cu
#define FL_RESEQ_DISCARD_PACKETS       0x1070u
#define FL_TX_PACKETS(p)               (0x1080u + 4u * (p))   /* p = 0 to 7 */
#define FL_TX_BYTES(p)                 (0x10A0u + 4u * (p))   /* p = 0 to 7 */
#define FL_TX_CLASS_PACKETS(c)         (0x10C0u + 4u * (c))   /* c = 0 to 7 */
#define FL_DATA_CELLS_TX               0x10ECu
#define FL_CTRL_CELLS_TX               0x10F0u
#define FL_ADM_ADMIT                   0x10F4u
#define FL_SYNC_LOST(l)                (0x1100u + 4u * (l))   /* l = 0 to 7 */
#define FL_CREDIT_GRANTS(p)            (0x1120u + 4u * (p))   /* p = 0 to 7 */
#define FL_CREDIT_GRANT_CELLS(c)       (0x1140u + 4u * (c))   /* c = 0 to 7 */
#define FL_CREDIT_CLOSE_GRANTS         0x1160u
#define FL_CREDIT_REFUSED              0x1164u
#define FL_CREDIT_RESTARTS             0x1168u
#define FL_CREDIT_PEER_DOWN            0x116Cu
#define FL_CREDIT_CELLS_TX             0x1170u

/* Peaks since reset or the last write to them (any write clears) */
#define FL_PEAK_RESEQ                  0x10E0u
#define FL_PEAK_EGQ                    0x10E4u
#define FL_PEAK_ADM                    0x10E8u

#endif /* FL_REGS_H */
