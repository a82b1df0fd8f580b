#ifndef CLN_SWA_REGS_H
#define CLN_SWA_REGS_H

#include <stdint.h>

/* global registers */
#define CLN_REG_VERSION        0x000u
#define CLN_REG_BUILD          0x004u
#define CLN_REG_IRQ_STATUS     0x010u
#define CLN_REG_IRQ_ENABLE     0x014u
#define CLN_REG_PROF_ADDR_LO   0x020u
#define CLN_REG_PROF_ADDR_HI   0x024u
#define CLN_REG_PROF_CMD       0x028u
#define CLN_REG_PROF_STATUS    0x02Cu
#define CLN_REG_ENG_PARK       0x030u
#define CLN_REG_ENG_STATUS     0x034u
#define CLN_REG_CELLS_LO       0x038u
#define CLN_REG_CELLS_HI       0x03Cu
#define CLN_REG_PROF_SLOT(s)   (0x040u + 4u * (s))
#define CLN_REG_PROF_PINS(s)   (0x060u + 4u * (s))

/* queue registers */
#define CLN_REG_QUEUE(q)       (0x100u + 0x40u * (q))
#define CLN_QREG_SQ_BASE_LO    0x00u
#define CLN_QREG_SQ_BASE_HI    0x04u
#define CLN_QREG_CQ_BASE_LO    0x08u
#define CLN_QREG_CQ_BASE_HI    0x0Cu
#define CLN_QREG_SIZE          0x10u
#define CLN_QREG_SQ_TAIL       0x14u
#define CLN_QREG_SQ_HEAD       0x18u
#define CLN_QREG_CQ_HEAD       0x1Cu
#define CLN_QREG_CQ_TAIL       0x20u
#define CLN_QREG_CTRL          0x24u
#define CLN_QREG_STATUS        0x28u
#define CLN_QREG_COAL          0x2Cu
#define CLN_QREG_COUNT         0x30u

/* version */
#define CLN_VERSION_MAJOR(v)   (((v) >> 16) & 0xFFFFu)
#define CLN_VERSION_MINOR(v)   ((v) & 0xFFFFu)
#define CLN_VERSION_1_0        0x00010000u
#define CLN_VERSION_1_1        0x00010001u
#define CLN_VERSION_1_2        0x00010002u

/* build */
#define CLN_BUILD_TRACEBACK    (1u << 0)
#define CLN_BUILD_PROTEIN      (1u << 1)
#define CLN_BUILD_ADAPTIVE     (1u << 2)
#define CLN_BUILD_ENGINES(v)   (((v) >> 8) & 0xFu)
#define CLN_BUILD_CELLS(v)     (((v) >> 16) & 0xFFu)

/* interrupt causes */
#define CLN_IRQ_QUEUE(q)       (1u << (q))
#define CLN_IRQ_COMMIT_DONE    (1u << 8)
#define CLN_IRQ_COMMIT_FAIL    (1u << 9)
#define CLN_IRQ_FATAL          (1u << 10)

/* profile commit */
#define CLN_PROF_CMD_GO        (1u << 31)
#define CLN_PROF_STATUS_BUSY   (1u << 0)
#define CLN_PROF_RESULT(v)     (((v) >> 4) & 0xFu)
#define CLN_PROF_RESULT_SLOT(v) (((v) >> 8) & 0x7u)
#define CLN_PROF_RESULT_GEN(v) (((v) >> 16) & 0xFFFFu)
#define CLN_PRES_NONE          0u
#define CLN_PRES_DONE          1u
#define CLN_PRES_REJECTED      2u
#define CLN_PRES_BUSY          3u
#define CLN_PRES_READ_ERR      4u

/* queue control and status */
#define CLN_QCTRL_ENABLE       (1u << 0)
#define CLN_QCTRL_DRAIN        (1u << 1)
#define CLN_QCTRL_ABORT        (1u << 2)
#define CLN_QCTRL_RESET        (1u << 3)
#define CLN_QCTRL_WEIGHT(w)    (((uint32_t)(w) & 0xFFu) << 8)
#define CLN_QSTAT_IDLE         (1u << 0)
#define CLN_QSTAT_ABORT_BUSY   (1u << 2)
#define CLN_QSTAT_RESET_BUSY   (1u << 3)
#define CLN_QSTAT_FATAL        (1u << 4)
#define CLN_QSTAT_INFLIGHT(v)  (((v) >> 8) & 0x3Fu)
#define CLN_QSIZE(sq_log2, cq_log2) (((uint32_t)(sq_log2) & 0xFu) | (((uint32_t)(cq_log2) & 0xFu) << 8))
#define CLN_COAL(count, timer) (((uint32_t)(count) & 0xFFu) | ((uint32_t)(timer) << 8))

/* descriptor control word */
#define CLN_MODE_GLOBAL        0u
#define CLN_MODE_SEMI          1u
#define CLN_MODE_LOCAL         2u
#define CLN_MODE_MAP           3u
#define CLN_CTRL_MODE(m)       ((uint32_t)(m) & 0x3u)
#define CLN_CTRL_PROTEIN       (1u << 2)
#define CLN_CTRL_CIGAR         (1u << 3)
#define CLN_CTRL_SLOT(s)       (((uint32_t)(s) & 0x7u) << 4)
#define CLN_CTRL_QRC           (1u << 7)
#define CLN_CTRL_QENC_4BIT     (1u << 8)
#define CLN_CTRL_TENC_4BIT     (1u << 9)
#define CLN_CTRL_QOFF(o)       (((uint32_t)(o) & 0x3u) << 16)
#define CLN_CTRL_TOFF(o)       (((uint32_t)(o) & 0x3u) << 18)

struct cln_desc {
    uint64_t cookie;
    uint64_t query_addr;
    uint64_t target_addr;
    uint64_t result_addr;
    uint32_t query_len;
    uint32_t target_len;
    uint32_t result_size;
    uint32_t control;
    uint32_t reserved[4];
};

struct cln_cpl {
    uint64_t cookie;
    int32_t score;
    uint16_t query_start;
    uint16_t query_end;
    uint16_t target_start;
    uint16_t target_end;
    uint32_t cigar_words;
    uint8_t status;
    uint8_t flags;
    uint16_t sq_index;
    uint16_t generation;
    uint16_t info;
};

#define CLN_CPL_SLOT(info)     ((info) & 0x7u)
#define CLN_CPL_QUEUE(info)    (((info) >> 4) & 0x7u)
#define CLN_CPL_ENGINE(info)   (((info) >> 8) & 0x3u)
#define CLN_CPL_PHASE(info)    (((info) >> 15) & 0x1u)

/* completion status */
#define CLN_ST_OK              0x00u
#define CLN_ST_BELOW_MIN       0x01u
#define CLN_ST_ABORTED         0x02u
#define CLN_ST_BAD_MODE        0x10u
#define CLN_ST_BAD_LENGTH      0x11u
#define CLN_ST_BAD_PROFILE     0x12u
#define CLN_ST_BAD_BUFFER      0x13u
#define CLN_ST_UNSUPPORTED     0x14u
#define CLN_ST_BAD_INDEX       0x15u
#define CLN_ST_DESC_READ_ERR   0x20u
#define CLN_ST_SEQ_READ_ERR    0x21u
#define CLN_ST_WRITE_ERR       0x22u
#define CLN_ST_CIGAR_OVERFLOW  0x23u
#define CLN_ST_END_UNREACHABLE 0x24u
#define CLN_ST_INDEX_READ_ERR  0x25u

#define CLN_FLAG_CLIPPED       (1u << 0)
#define CLN_FLAG_REJECTED      (1u << 1)
#define CLN_FLAG_ZDROP         (1u << 2)
#define CLN_FLAG_NO_CHAIN      (1u << 4)
#define CLN_FLAG_TRUNCATED     (1u << 5)
#define CLN_FLAG_WINDOW_CLIPPED (1u << 6)

/* cigar words */
#define CLN_CIGAR_M            0u
#define CLN_CIGAR_I            1u
#define CLN_CIGAR_D            2u
#define CLN_CIGAR_OP(w)        ((w) & 0xFu)
#define CLN_CIGAR_LEN(w)       ((w) >> 4)

/* profile image */
#define CLN_PROF_IMAGE_BYTES   1056u
#define CLN_PROF_FLAG_ADAPTIVE (1u << 0)
#define CLN_PROF_FLAG_TWO_PIECE (1u << 1)
#define CLN_PROF_IMG_GO2_BYTE  12u
#define CLN_PROF_IMG_GE2_BYTE  13u

struct cln_profile_image {
    uint8_t gap_open;
    uint8_t gap_extend;
    uint8_t band_width;
    uint8_t flags;
    uint32_t zdrop;
    int32_t min_score;
    uint8_t gap_open2;
    uint8_t gap_extend2;
    uint8_t reserved[18];
    int8_t table[32][32];
};

/* map jobs: the index header, 64 bytes at the descriptor's target address */
#define CLN_MAP_JOBS           8u
#define CLN_MAP_CHAINS_MAX     4u
#define CLN_MAP_REC_BYTES      64u

struct cln_map_index {
    uint64_t ref_addr;
    uint32_t ref_len;
    uint8_t ref_enc;
    uint8_t k;
    uint8_t w;
    uint8_t bucket_bits;
    uint64_t bucket_addr;
    uint64_t pos_addr;
    uint16_t repeat_limit;
    uint16_t max_gap;
    uint16_t max_dist;
    uint8_t gap_lin;
    uint8_t gap_log;
    int16_t min_score;
    uint8_t min_anchors;
    uint8_t chains;
    uint16_t margin;
    uint8_t reserved[18];
};

/* bucket table entry v at bucket_addr + 8v, position table entry e at pos_addr + 8e */
#define CLN_MAP_BKT_OFFSET(e)  ((uint32_t)(e))
#define CLN_MAP_BKT_COUNT(e)   ((uint32_t)((e) >> 32))
#define CLN_MAP_POS_REF(e)     ((uint32_t)(e))
#define CLN_MAP_POS_KEY(e)     ((uint32_t)((e) >> 32) & 0x7FFFFFFFu)
#define CLN_MAP_POS_MINUS(e)   ((uint32_t)((e) >> 63))

/* chain record c at result_addr + 64c, its result half laid out as a completion entry with phase 0 */
struct cln_map_chain {
    uint32_t window_start;
    uint16_t window_len;
    uint16_t query_off;
    uint32_t r0;
    uint16_t q0;
    uint16_t q1;
    uint32_t r1;
    int32_t score;
    uint16_t anchors;
    uint8_t flags;
    uint8_t index;
    uint32_t share_words;
    struct cln_cpl result;
};

#define CLN_MAP_REC_MINUS      (1u << 0)
#define CLN_MAP_REC_CLIP_START (1u << 1)
#define CLN_MAP_REC_CLIP_END   (1u << 2)

/* fields of a map job's completion entry */
#define CLN_MAP_CPL_MINIMIZERS(c) ((c)->target_start)
#define CLN_MAP_CPL_ANCHORS(c)    ((c)->target_end)
#define CLN_MAP_CPL_CHAINS(c)     ((c)->cigar_words)

#endif
