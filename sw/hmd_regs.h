/* Hamadan-MIMO register map */

#ifndef HMD_REGS_H
#define HMD_REGS_H

#include <stdint.h>

/* Register offsets */
#define HMD_ID              0x000u
#define HMD_CONFIG          0x004u
#define HMD_CTRL            0x008u
#define HMD_STATUS          0x00Cu
#define HMD_IRQ_STATUS      0x010u
#define HMD_IRQ_ENABLE      0x014u
#define HMD_ERROR           0x018u
#define HMD_PUSH            0x020u
#define HMD_QUEUE_LEVEL     0x024u
#define HMD_ABORT           0x028u
#define HMD_WIN_STATUS      0x02Cu
#define HMD_WIN_CLOSE       0x030u
#define HMD_CMP_LEVEL       0x040u
#define HMD_CMP_HEAD        0x044u
#define HMD_CMP_CYCLES      0x048u
#define HMD_CMP_SAT         0x04Cu
#define HMD_CMP_GROUPS      0x050u
#define HMD_CMP_ERRORS      0x054u
#define HMD_CMP_POP         0x058u
#define HMD_D_CONTROL       0x100u
#define HMD_D_GROUPS        0x104u
#define HMD_D_MASK_LO       0x108u
#define HMD_D_MASK_HI       0x10Cu
#define HMD_D_MOD           0x110u
#define HMD_D_REG           0x114u
#define HMD_D_JACOBI        0x118u
#define HMD_D_LLR_SCALE     0x11Cu
#define HMD_D_POWER(i)      (0x120u + 4u * (i))

/* ID: "HM", then the major and minor version of the release */
#define HMD_ID_NAME         0x484Du
#define HMD_VERSION_MAJOR   1u
#define HMD_VERSION_MINOR   1u
#define HMD_ID_VALUE        ((HMD_ID_NAME << 16) | (HMD_VERSION_MAJOR << 8) | HMD_VERSION_MINOR)

/* CONFIG */
#define HMD_CONFIG_NUM_ANT(v)       ((v) & 0xFFu)
#define HMD_CONFIG_NUM_LAYERS(v)    (((v) >> 8) & 0xFFu)
#define HMD_CONFIG_QUEUE_DEPTH(v)   (((v) >> 16) & 0xFu)
#define HMD_CONFIG_UL_EXACT         (1u << 24)
#define HMD_CONFIG_DOWNLINK         (1u << 25)
#define HMD_CONFIG_JACOBI           (1u << 26)
#define HMD_CONFIG_KBEST            (1u << 27)

/* CTRL */
#define HMD_CTRL_ENABLE             (1u << 0)

/* STATUS */
#define HMD_STATUS_BUSY             (1u << 0)
#define HMD_STATUS_QUEUE_LEVEL(v)   (((v) >> 4) & 0xFu)
#define HMD_STATUS_BANKS(v)         (((v) >> 8) & 0x3u)
#define HMD_STATUS_CONTEXTS(v)      (((v) >> 12) & 0xFu)

/* IRQ_STATUS and IRQ_ENABLE */
#define HMD_IRQ_DONE                (1u << 0)
#define HMD_IRQ_REFUSED             (1u << 1)
#define HMD_IRQ_JOB_ERROR           (1u << 2)
#define HMD_IRQ_LOST                (1u << 3)

/* ERROR */
#define HMD_ERROR_REASON(v)         ((v) & 0xFu)
#define HMD_ERROR_REFUSED           (1u << 8)
#define HMD_ERROR_LOST              (1u << 9)

/* PUSH read-back */
#define HMD_PUSH_REASON(v)          ((v) & 0xFu)
#define HMD_PUSH_DONE               (1u << 8)

/* Push refusal reasons, in priority order */
#define HMD_RSN_NONE                0u
#define HMD_RSN_QUEUE_FULL          1u
#define HMD_RSN_RANGE               2u
#define HMD_RSN_DL_JACOBI           3u
#define HMD_RSN_NOT_BUILT           4u  /* K-best mode, HMD_CONFIG_KBEST clear */
#define HMD_RSN_FEW_ANT             5u
#define HMD_RSN_LAYERS              6u
#define HMD_RSN_POWER               7u
#define HMD_RSN_TAG_USED            8u
#define HMD_RSN_TAG_WINDOW          9u
#define HMD_RSN_KB_DL               10u
#define HMD_RSN_KB_LAYERS           11u
#define HMD_RSN_KB_OUTSEL           12u

/* WIN_STATUS and WIN_CLOSE */
#define HMD_WIN_TAG(v, port)        (((v) >> (8u * (port))) & 0xFFu)
#define HMD_WIN_OPEN(v, port)       (((v) >> (24u + (port))) & 0x1u)
#define HMD_PORT_CE                 0u
#define HMD_PORT_RX                 1u
#define HMD_PORT_SYM                2u

/* CMP_HEAD */
#define HMD_CMP_TAG(v)              ((v) & 0xFFu)
#define HMD_CMP_STATUS(v)           (((v) >> 8) & 0xFu)
#define HMD_CMP_DIR(v)              (((v) >> 12) & 0x1u)
#define HMD_CMP_VALID               (1u << 31)
#define HMD_DIR_UPLINK              0u
#define HMD_DIR_DOWNLINK            1u

/* CMP_GROUPS and CMP_ERRORS */
#define HMD_CMP_NS_GROUPS(v)        ((v) & 0xFFFFu)
#define HMD_CMP_GROUPS_OUT(v)       (((v) >> 16) & 0xFFFFu)
#define HMD_CMP_PORT_ERRORS(v)      ((v) & 0xFFFFu)
#define HMD_CMP_STRAY(v)            (((v) >> 16) & 0xFFFFu)

/* End-of-job status codes */
#define HMD_ST_OK                   0u
#define HMD_ST_ABORT                1u
#define HMD_ST_TAG                  2u
#define HMD_ST_INDEX                3u
#define HMD_ST_SHORT                4u
#define HMD_ST_LONG                 5u

/* D_CONTROL */
#define HMD_DC_TAG(t)               ((uint32_t)(t) & 0xFFu)
#define HMD_DC_DOWNLINK             (1u << 8)
#define HMD_DC_JACOBI               (1u << 9)
#define HMD_DC_ITER(n)              ((((uint32_t)(n) - 1u) & 0x3u) << 10)
#define HMD_DC_GSIZE(code)          (((uint32_t)(code) & 0x3u) << 12)
#define HMD_DC_EQ_SYMBOLS           (1u << 14)
#define HMD_DC_KBEST                (1u << 15)
#define HMD_DC_LAYERS(n)            (((uint32_t)(n) & 0x1Fu) << 16)

/* Jacobi iterations: an uplink Jacobi job runs 1 to HMD_JACOBI_ITER_MAX */
#define HMD_JACOBI_ITER_MAX         4u

/* K-best layers: a K-best job has 1 to HMD_KBEST_LAYERS_MAX */
#define HMD_KBEST_LAYERS_MAX        8u

#define HMD_GSIZE_12                0u
#define HMD_GSIZE_24                1u
#define HMD_GSIZE_48                2u

/* D_MOD */
#define HMD_MOD_QPSK                0u
#define HMD_MOD_QAM16               1u
#define HMD_MOD_QAM64               2u
#define HMD_MOD_QAM256              3u
#define HMD_D_MOD_LAYER(l, code)    (((uint32_t)(code) & 0x3u) << (2u * (l)))

/* D_JACOBI: Jacobi weight, unsigned F=15, 1 to 32768 (one) */
#define HMD_D_JACOBI_WEIGHT(w)      ((uint32_t)(w) & 0xFFFFu)
#define HMD_JACOBI_WEIGHT_ONE       32768u

/* D_POWER0..7: two downlink layer powers a word, unsigned F=14 */
#define HMD_D_POWER_WORD(l)         HMD_D_POWER((uint32_t)(l) / 2u)
#define HMD_D_POWER_LAYER(l, p)     (((uint32_t)(p) & 0xFFFFu) << (16u * ((uint32_t)(l) & 1u)))
#define HMD_POWER_UNIT              16384u
#define HMD_POWER_SPREAD_MAX        251u

/* TUSER of the output ports */
#define HMD_TUSER_TAG(u)            ((u) & 0xFFu)
#define HMD_TUSER_GROUP(u)          (((u) >> 8) & 0x3FFu)
#define HMD_TUSER_SYMBOL(u)         (((u) >> 18) & 0xFu)
#define HMD_TUSER_EOJ(u)            (((u) >> 22) & 0x1u)
#define HMD_TUSER_NS(u)             (((u) >> 23) & 0x1u)
#define HMD_TUSER_STATUS(u)         (((u) >> 24) & 0xFu)

#endif
