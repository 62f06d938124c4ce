#ifndef DPK_REGS_H
#define DPK_REGS_H

#include <stdint.h>

/* global registers */
#define DPK_REG_ID             0x000u
#define DPK_REG_VERSION        0x004u
#define DPK_REG_STATUS         0x008u
#define DPK_REG_ALARM_CLEAR    0x00Cu
#define DPK_REG_IRQ_STATUS     0x010u
#define DPK_REG_ENTROPY_CUTOFF 0x014u
#define DPK_REG_RESEED_LIMIT   0x018u
#define DPK_REG_KA_CTRL        0x01Cu

#define DPK_ID_VALUE      0x44504B4Du
#define DPK_VERSION_VALUE 0x00010001u

/* global register fields */
#define DPK_STATUS_ALARM              (1u << 0)
#define DPK_STATUS_ALARM_IN           (1u << 1)
#define DPK_STATUS_BUSY               (1u << 2)
#define DPK_STATUS_ZEROIZING          (1u << 3)
#define DPK_STATUS_ACTIVE_CTX_SHIFT   8u
#define DPK_STATUS_ACTIVE_CTX_MASK    (0xFu << DPK_STATUS_ACTIVE_CTX_SHIFT)
#define DPK_ALARM_CLEAR_CLEAR         (1u << 0)
#define DPK_IRQ_STATUS_CTX(c)         (1u << (c))
#define DPK_IRQ_STATUS_CTX_MASK       0x0000FFFFu
#define DPK_IRQ_STATUS_ALARM          (1u << 16)
#define DPK_ENTROPY_CUTOFF_MASK       0xFFu
#define DPK_ENTROPY_CUTOFF_RESET      16u
#define DPK_RESEED_LIMIT_MASK         0xFFFFu
/* at least the largest step bound of a four-lane multiplication with hiding over the six
   parameter sets (35,092 steps, r2 at n = 57,637 with omega_r = 150), so that no reseed falls
   inside such a multiplication at the reset value; firmware that lowers the limit gives that up */
#define DPK_RESEED_LIMIT_RESET        36864u
/* a set LOCK ignores every later write to KA_CTRL until reset */
#define DPK_KA_CTRL_ENABLE(c)         (1u << (c))
#define DPK_KA_CTRL_ENABLE_MASK       0x0000FFFFu
#define DPK_KA_CTRL_LOCK              (1u << 31)

/* context register blocks */
#define DPK_NUM_CTX          16u
#define DPK_CTX_BASE         0x100u
#define DPK_CTX_STRIDE       0x40u
#define DPK_CTX_REG(c, off)  (DPK_CTX_BASE + DPK_CTX_STRIDE * (uint32_t)(c) + (off))

#define DPK_CTX_DESC_BASE 0x00u
#define DPK_CTX_DESC_SIZE 0x04u
#define DPK_CTX_DESC_TAIL 0x08u
#define DPK_CTX_DESC_HEAD 0x0Cu
#define DPK_CTX_CPL_BASE  0x10u
#define DPK_CTX_CPL_SIZE  0x14u
#define DPK_CTX_CPL_TAIL  0x18u
#define DPK_CTX_CPL_HEAD  0x1Cu
#define DPK_CTX_WIN_BASE  0x20u
#define DPK_CTX_WIN_END   0x24u
#define DPK_CTX_CTRL      0x28u
#define DPK_CTX_STATUS    0x2Cu
#define DPK_CTX_IRQ       0x30u

/* context register fields */
#define DPK_DESC_BASE_MASK 0xFFFFFF80u
#define DPK_CPL_BASE_MASK  0xFFFFFFF0u
#define DPK_WIN_MASK       0xFFFFFFF8u
#define DPK_RING_IDX_MASK  0xFFFFu
#define DPK_RING_MIN_SIZE  2u

#define DPK_CTRL_ENABLE (1u << 0)
#define DPK_CTRL_ABORT  (1u << 1)
#define DPK_CTRL_IRQ_EN (1u << 2)

#define DPK_CTX_STATUS_RUNNING           (1u << 0)
#define DPK_CTX_STATUS_PENDING           (1u << 1)
#define DPK_CTX_STATUS_CPL_FULL          (1u << 2)
#define DPK_CTX_STATUS_RING_FAULT        (1u << 3)
#define DPK_CTX_STATUS_LAST_STATUS_SHIFT 8u
#define DPK_CTX_STATUS_LAST_STATUS_MASK  (0xFFu << DPK_CTX_STATUS_LAST_STATUS_SHIFT)

#define DPK_CTX_IRQ_DONE  (1u << 0)
#define DPK_CTX_IRQ_FAULT (1u << 1)

/* ring index step, 0 once the index reaches the ring size */
#define DPK_RING_NEXT(idx, size) \
  ((((uint32_t)(idx) + 1u) >= (uint32_t)(size)) ? 0u : ((uint32_t)(idx) + 1u))

/* opcodes and status codes */
#define DPK_OP_KEYGEN 1u
#define DPK_OP_ENCAPS 2u
#define DPK_OP_DECAPS 3u

#define DPK_ST_OK      0u
#define DPK_ST_DESC    1u
#define DPK_ST_PARAM   2u
#define DPK_ST_WINDOW  3u
#define DPK_ST_BUS     4u
#define DPK_ST_ENTROPY 5u
#define DPK_ST_ABORT   6u
#define DPK_ST_ALARM   7u
#define DPK_ST_KEY     8u

/* descriptor */
#define DPK_DESC_BYTES 128u
#define DPK_DESC_WORDS 16u

#define DPK_DESC_W_HEAD  0u
#define DPK_DESC_W_PARAM 1u
#define DPK_DESC_W_EK    2u
#define DPK_DESC_W_DK0   3u
#define DPK_DESC_W_DK1   4u
#define DPK_DESC_W_CT    5u
#define DPK_DESC_W_KEY0  6u
#define DPK_DESC_W_KEY1  7u
#define DPK_DESC_W_SUPP  8u

#define DPK_DESC_OPCODE_SHIFT 0u
#define DPK_DESC_OPCODE_MASK  UINT64_C(0xFF)
#define DPK_DESC_FLAGS_SHIFT  8u
#define DPK_DESC_FLAGS_MASK   UINT64_C(0xFF)
#define DPK_DESC_TAG_SHIFT    32u
#define DPK_DESC_TAG_MASK     UINT64_C(0xFFFFFFFF)

#define DPK_FLAG_LANES_SHIFT 0u
#define DPK_FLAG_LANES_MASK  0x3u
#define DPK_FLAG_LANES_1     0x0u
#define DPK_FLAG_LANES_2     0x1u
#define DPK_FLAG_LANES_4     0x2u
#define DPK_FLAG_HIDING      (1u << 2)
#define DPK_FLAG_KEY_MEM     (1u << 3)
#define DPK_FLAG_KEY_PORT    (1u << 4)
#define DPK_FLAG_SUPPLIED    (1u << 5)
#define DPK_FLAG_RESERVED    0xC0u

#define DPK_DESC_HEAD(op, flags, tag)                                        \
  ((((uint64_t)(op) & DPK_DESC_OPCODE_MASK) << DPK_DESC_OPCODE_SHIFT) |      \
   (((uint64_t)(flags) & DPK_DESC_FLAGS_MASK) << DPK_DESC_FLAGS_SHIFT) |     \
   (((uint64_t)(tag) & DPK_DESC_TAG_MASK) << DPK_DESC_TAG_SHIFT))

/* address words hold a 32-bit byte address, 8-byte aligned, upper half zero */
#define DPK_ADDR_ALIGN 8u
#define DPK_ADDR_WORD(addr) ((uint64_t)(uint32_t)(addr))

/* parameter block */
#define DPK_PARAM_BYTES 128u
#define DPK_PARAM_WORDS 16u

#define DPK_PARAM_N_SHIFT       0u
#define DPK_PARAM_N_MASK        UINT64_C(0xFFFF)
#define DPK_PARAM_OMEGA_SHIFT   16u
#define DPK_PARAM_OMEGA_MASK    UINT64_C(0xFF)
#define DPK_PARAM_OMEGA_R_SHIFT 24u
#define DPK_PARAM_OMEGA_R_MASK  UINT64_C(0xFF)
#define DPK_PARAM_L_SHIFT       32u
#define DPK_PARAM_L_MASK        UINT64_C(0xFFFF)

#define DPK_PARAM_N_MU_SHIFT      0u
#define DPK_PARAM_N_MU_MASK       UINT64_C(0xFFFFFF)
#define DPK_PARAM_THRESHOLD_SHIFT 32u
#define DPK_PARAM_THRESHOLD_MASK  UINT64_C(0xFFFFFF)

#define DPK_PARAM_N1_SHIFT         0u
#define DPK_PARAM_K_SHIFT          8u
#define DPK_PARAM_DELTA_SHIFT      16u
#define DPK_PARAM_RM_DUP_SHIFT     24u
#define DPK_PARAM_FIELD_POLY_SHIFT 32u

#define DPK_PARAM_SIGMA_BYTES_SHIFT 40u
#define DPK_PARAM_SIGMA_BYTES_MASK  UINT64_C(0x3F)
#define DPK_PARAM_KS_STD_SHIFT      48u
#define DPK_PARAM_FW_BE_SHIFT       49u
#define DPK_PARAM_FW_CHUNK_SHIFT    50u
#define DPK_PARAM_FWR_PAD_SHIFT     51u

#define DPK_PARAM_DOM_G_SHIFT   0u
#define DPK_PARAM_DOM_H_SHIFT   8u
#define DPK_PARAM_DOM_I_SHIFT   16u
#define DPK_PARAM_DOM_J_SHIFT   24u
#define DPK_PARAM_DOM_XOF_SHIFT 32u

#define DPK_PARAM_HASH_SHA3_SHIFT   40u
#define DPK_PARAM_HASH_RATE72_SHIFT 48u
#define DPK_PARAM_HASH_MASK         UINT64_C(0x1F)

/* one bit per hash in hash_sha3 and hash_rate72 */
#define DPK_HASH_G   (1u << 0)
#define DPK_HASH_H   (1u << 1)
#define DPK_HASH_I   (1u << 2)
#define DPK_HASH_J   (1u << 3)
#define DPK_HASH_XOF (1u << 4)

#define DPK_PARAM_BYTE_MASK UINT64_C(0xFF)

#define DPK_PARAM_W0(n, omega, omega_r, l)                                   \
  ((((uint64_t)(n) & DPK_PARAM_N_MASK) << DPK_PARAM_N_SHIFT) |               \
   (((uint64_t)(omega) & DPK_PARAM_OMEGA_MASK) << DPK_PARAM_OMEGA_SHIFT) |   \
   (((uint64_t)(omega_r) & DPK_PARAM_OMEGA_R_MASK) << DPK_PARAM_OMEGA_R_SHIFT) | \
   (((uint64_t)(l) & DPK_PARAM_L_MASK) << DPK_PARAM_L_SHIFT))

#define DPK_PARAM_W1(n_mu, threshold)                                        \
  ((((uint64_t)(n_mu) & DPK_PARAM_N_MU_MASK) << DPK_PARAM_N_MU_SHIFT) |      \
   (((uint64_t)(threshold) & DPK_PARAM_THRESHOLD_MASK) << DPK_PARAM_THRESHOLD_SHIFT))

#define DPK_PARAM_W2(n1, k, delta, rm_dup, field_poly)                       \
  ((((uint64_t)(n1) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_N1_SHIFT) |          \
   (((uint64_t)(k) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_K_SHIFT) |            \
   (((uint64_t)(delta) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_DELTA_SHIFT) |    \
   (((uint64_t)(rm_dup) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_RM_DUP_SHIFT) |  \
   (((uint64_t)(field_poly) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_FIELD_POLY_SHIFT))

/* the fields of w2 that the first release left zero; a sigma_bytes of 0 gives seed_bytes */
#define DPK_PARAM_W2_CONF(sigma_bytes, ks_std, fw_be, fw_chunk, fwr_pad)                    \
  ((((uint64_t)(sigma_bytes) & DPK_PARAM_SIGMA_BYTES_MASK) << DPK_PARAM_SIGMA_BYTES_SHIFT) |  \
   (((uint64_t)(ks_std) & 1u) << DPK_PARAM_KS_STD_SHIFT) |                                   \
   (((uint64_t)(fw_be) & 1u) << DPK_PARAM_FW_BE_SHIFT) |                                     \
   (((uint64_t)(fw_chunk) & 1u) << DPK_PARAM_FW_CHUNK_SHIFT) |                               \
   (((uint64_t)(fwr_pad) & 1u) << DPK_PARAM_FWR_PAD_SHIFT))

#define DPK_PARAM_W3(dom_g, dom_h, dom_i, dom_j, dom_xof)                    \
  ((((uint64_t)(dom_g) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_DOM_G_SHIFT) |    \
   (((uint64_t)(dom_h) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_DOM_H_SHIFT) |    \
   (((uint64_t)(dom_i) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_DOM_I_SHIFT) |    \
   (((uint64_t)(dom_j) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_DOM_J_SHIFT) |    \
   (((uint64_t)(dom_xof) & DPK_PARAM_BYTE_MASK) << DPK_PARAM_DOM_XOF_SHIFT))

#define DPK_PARAM_W3_HASH(hash_sha3, hash_rate72)                                      \
  ((((uint64_t)(hash_sha3) & DPK_PARAM_HASH_MASK) << DPK_PARAM_HASH_SHA3_SHIFT) |       \
   (((uint64_t)(hash_rate72) & DPK_PARAM_HASH_MASK) << DPK_PARAM_HASH_RATE72_SHIFT))

#define DPK_PARAM_W_GEN_POLY   4u
#define DPK_PARAM_GEN_POLY_BYTES 64u

/* byte j of the generator polynomial lives in word 4 + j / 8 */
#define DPK_PARAM_GEN_POLY_BYTE(g, j) \
  (((uint64_t)(g) & DPK_PARAM_BYTE_MASK) << (8u * ((uint32_t)(j) % 8u)))

/* byte layout, w12: hash input orders and domain positions */
#define DPK_PARAM_W_LAYOUT_ORDER 12u
#define DPK_PARAM_ORDER_H_SHIFT       0u
#define DPK_PARAM_ORDER_G_SHIFT       16u
#define DPK_PARAM_ORDER_J_SHIFT       32u
#define DPK_PARAM_ORDER_MASK          UINT64_C(0xFFFF)
#define DPK_PARAM_DOM_FIRST_I_SHIFT   48u
#define DPK_PARAM_DOM_FIRST_XOF_SHIFT 49u

/* position p of an order holds a 3-bit field code, bit 15 puts the domain byte first */
#define DPK_ORDER_CODE_BITS  3u
#define DPK_ORDER_CODE_MASK  0x7u
#define DPK_ORDER_POSITIONS  5u
#define DPK_ORDER_DOM_FIRST  0x8000u
#define DPK_ORDER_CODE(code, p) \
  (((uint32_t)(code) & DPK_ORDER_CODE_MASK) << (DPK_ORDER_CODE_BITS * (uint32_t)(p)))

#define DPK_H_FIELDS 2u
#define DPK_G_FIELDS 3u
#define DPK_J_FIELDS 5u

#define DPK_H_SEED_EK 0u
#define DPK_H_S       1u
#define DPK_G_HASH_EK 0u
#define DPK_G_MSG     1u
#define DPK_G_SALT    2u
#define DPK_J_HASH_EK 0u
#define DPK_J_SIGMA   1u
#define DPK_J_U       2u
#define DPK_J_V       3u
#define DPK_J_SALT    4u

#define DPK_ORDER_H_DEFAULT \
  (DPK_ORDER_CODE(DPK_H_SEED_EK, 0) | DPK_ORDER_CODE(DPK_H_S, 1))
#define DPK_ORDER_G_DEFAULT                                                  \
  (DPK_ORDER_CODE(DPK_G_HASH_EK, 0) | DPK_ORDER_CODE(DPK_G_MSG, 1) |         \
   DPK_ORDER_CODE(DPK_G_SALT, 2))
#define DPK_ORDER_J_DEFAULT                                                  \
  (DPK_ORDER_CODE(DPK_J_HASH_EK, 0) | DPK_ORDER_CODE(DPK_J_SIGMA, 1) |       \
   DPK_ORDER_CODE(DPK_J_U, 2) | DPK_ORDER_CODE(DPK_J_V, 3) |                 \
   DPK_ORDER_CODE(DPK_J_SALT, 4))

#define DPK_PARAM_W12(order_h, order_g, order_j, dom_first_i, dom_first_xof)          \
  ((((uint64_t)(order_h) & DPK_PARAM_ORDER_MASK) << DPK_PARAM_ORDER_H_SHIFT) |        \
   (((uint64_t)(order_g) & DPK_PARAM_ORDER_MASK) << DPK_PARAM_ORDER_G_SHIFT) |        \
   (((uint64_t)(order_j) & DPK_PARAM_ORDER_MASK) << DPK_PARAM_ORDER_J_SHIFT) |        \
   (((uint64_t)(dom_first_i) & 1u) << DPK_PARAM_DOM_FIRST_I_SHIFT) |                  \
   (((uint64_t)(dom_first_xof) & 1u) << DPK_PARAM_DOM_FIRST_XOF_SHIFT))

#define DPK_PARAM_W12_DEFAULT UINT64_C(0x0000468800880008)

/* byte layout, w13 to w15: offsets and sizes in bytes */
#define DPK_PARAM_OFFSET_MASK UINT64_C(0xFFFF)

#define DPK_PARAM_OFF_SEED_EK_SHIFT 0u
#define DPK_PARAM_OFF_S_SHIFT       16u
#define DPK_PARAM_EK_BYTES_SHIFT    32u
#define DPK_PARAM_SEED_BYTES_SHIFT  48u
#define DPK_PARAM_SEED_BYTES_MASK   UINT64_C(0x3F)
#define DPK_PARAM_SALT_BYTES_SHIFT  56u
#define DPK_PARAM_SALT_BYTES_MASK   UINT64_C(0x1F)

#define DPK_PARAM_OFF_SEED_DK_SHIFT  0u
#define DPK_PARAM_OFF_SIGMA_SHIFT    16u
#define DPK_PARAM_OFF_SEED_KEM_SHIFT 32u
#define DPK_PARAM_DK_BYTES_SHIFT     48u

#define DPK_PARAM_OFF_U_SHIFT    0u
#define DPK_PARAM_OFF_V_SHIFT    16u
#define DPK_PARAM_OFF_SALT_SHIFT 32u
#define DPK_PARAM_CT_BYTES_SHIFT 48u

#define DPK_PARAM_W13(off_seed_ek, off_s, ek_bytes, seed_bytes, salt_bytes)                 \
  ((((uint64_t)(off_seed_ek) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_SEED_EK_SHIFT) |     \
   (((uint64_t)(off_s) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_S_SHIFT) |                 \
   (((uint64_t)(ek_bytes) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_EK_BYTES_SHIFT) |           \
   (((uint64_t)(seed_bytes) & DPK_PARAM_SEED_BYTES_MASK) << DPK_PARAM_SEED_BYTES_SHIFT) |   \
   (((uint64_t)(salt_bytes) & DPK_PARAM_SALT_BYTES_MASK) << DPK_PARAM_SALT_BYTES_SHIFT))

#define DPK_PARAM_W14(off_seed_dk, off_sigma, off_seed_kem, dk_bytes)                      \
  ((((uint64_t)(off_seed_dk) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_SEED_DK_SHIFT) |    \
   (((uint64_t)(off_sigma) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_SIGMA_SHIFT) |        \
   (((uint64_t)(off_seed_kem) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_SEED_KEM_SHIFT) |  \
   (((uint64_t)(dk_bytes) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_DK_BYTES_SHIFT))

#define DPK_PARAM_W15(off_u, off_v, off_salt, ct_bytes)                                \
  ((((uint64_t)(off_u) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_U_SHIFT) |            \
   (((uint64_t)(off_v) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_V_SHIFT) |            \
   (((uint64_t)(off_salt) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_OFF_SALT_SHIFT) |      \
   (((uint64_t)(ct_bytes) & DPK_PARAM_OFFSET_MASK) << DPK_PARAM_CT_BYTES_SHIFT))

/* field lengths in bytes, vectors packed */
#define DPK_BYTES_OF_BITS(bits) (((uint32_t)(bits) + 7u) / 8u)
#define DPK_S_BYTES(n)          DPK_BYTES_OF_BITS(n)
#define DPK_U_BYTES(n)          DPK_BYTES_OF_BITS(n)
#define DPK_V_BYTES(l)          ((uint32_t)(l) / 8u)

/* default layout */
#define DPK_DEFAULT_SEED_BYTES 32u
#define DPK_DEFAULT_SALT_BYTES 16u
#define DPK_DEFAULT_DK_BYTES   96u
#define DPK_DEFAULT_EK_BYTES(n) (DPK_DEFAULT_SEED_BYTES + DPK_S_BYTES(n))
#define DPK_DEFAULT_CT_BYTES(n, l) \
  (DPK_U_BYTES(n) + DPK_V_BYTES(l) + DPK_DEFAULT_SALT_BYTES)

#define DPK_PARAM_W13_DEFAULT(n)                                             \
  DPK_PARAM_W13(0u, DPK_DEFAULT_SEED_BYTES, DPK_DEFAULT_EK_BYTES(n),         \
                DPK_DEFAULT_SEED_BYTES, DPK_DEFAULT_SALT_BYTES)
#define DPK_PARAM_W14_DEFAULT                                                \
  DPK_PARAM_W14(0u, DPK_DEFAULT_SEED_BYTES, 2u * DPK_DEFAULT_SEED_BYTES,     \
                DPK_DEFAULT_DK_BYTES)
#define DPK_PARAM_W15_DEFAULT(n, l)                                          \
  DPK_PARAM_W15(0u, DPK_U_BYTES(n), DPK_U_BYTES(n) + DPK_V_BYTES(l),         \
                DPK_DEFAULT_CT_BYTES(n, l))

/* layout limits */
#define DPK_SEED_BYTES_MAX  32u
#define DPK_SIGMA_BYTES_MAX 32u
#define DPK_SALT_BYTES_MAX  16u
#define DPK_CT_BYTES_MAX    16384u

/* a buffer is checked against the window over its size rounded up to whole words */
#define DPK_WINDOW_BYTES(size) (8u * (((uint32_t)(size) + 7u) / 8u))

/* parameter limits */
#define DPK_N_MIN              64u
#define DPK_N_MAX              65535u
#define DPK_COEF_SLOTS         512u
#define DPK_SPARE_COEFS        64u
#define DPK_N1_MAX             128u
#define DPK_DELTA_MAX          32u
#define DPK_K_MAX              32u
#define DPK_RM_BITS            128u
#define DPK_HIDING_MIN_WORDS   16u

/* completion record */
#define DPK_CPL_BYTES 16u
#define DPK_CPL_WORDS 2u

#define DPK_CPL_TAG_SHIFT      0u
#define DPK_CPL_TAG_MASK       UINT64_C(0xFFFFFFFF)
#define DPK_CPL_STATUS_SHIFT   32u
#define DPK_CPL_STATUS_MASK    UINT64_C(0xFF)
#define DPK_CPL_OPCODE_SHIFT   40u
#define DPK_CPL_OPCODE_MASK    UINT64_C(0xFF)
#define DPK_CPL_CTX_SHIFT      48u
#define DPK_CPL_CTX_MASK       UINT64_C(0xF)
/* set for every job whose descriptor had SUPPLIED and passed the DESC check */
#define DPK_CPL_SUPPLIED_SHIFT 52u
#define DPK_CPL_SUPPLIED_MASK  UINT64_C(0x1)
#define DPK_CPL_CYCLES_SHIFT   0u
#define DPK_CPL_CYCLES_MASK    UINT64_C(0xFFFFFFFF)
#define DPK_CPL_INDEX_SHIFT    32u
#define DPK_CPL_INDEX_MASK     UINT64_C(0xFFFF)

#define DPK_CPL_FIELD(word, name) \
  ((uint32_t)(((word) >> DPK_CPL_##name##_SHIFT) & DPK_CPL_##name##_MASK))

/* conformant parameter blocks, sixteen words each for uint64_t[DPK_PARAM_WORDS] */
/* begin of the section generated by sw/tools/gen_std_params.py */

#define DPK_PARAM_HQC1_STD                                              \
  { UINT64_C(0x000045004B424505), UINT64_C(0x00FFDB89000003B5),         \
    UINT64_C(0x000F101D030F102E), UINT64_C(0x00050F0103020100),         \
    UINT64_C(0x4B6F75B074994559), UINT64_C(0x8B15D241E9F2E949),         \
    UINT64_C(0x6EAED2697643AD67), UINT64_C(0x0000B5FF52E4454A),         \
    UINT64_C(0x0000000000000000), UINT64_C(0x0000000000000000),         \
    UINT64_C(0x0000000000000000), UINT64_C(0x0000000000000000),         \
    UINT64_C(0x0000468800880008), UINT64_C(0x102008C100200000),         \
    UINT64_C(0x0050003000200000), UINT64_C(0x1151114108A10000) }

#define DPK_PARAM_HQC3_STD                                              \
  { UINT64_C(0x00008C0072648C0B), UINT64_C(0x00FF7811000001D3),         \
    UINT64_C(0x000F181D05101838), UINT64_C(0x00050F0103020100),         \
    UINT64_C(0x281B68FD18EFD82D), UINT64_C(0x9EE086E3D2A3326B),         \
    UINT64_C(0x2B52A4EE019E0D77), UINT64_C(0xE81DBD328EF6E80F),         \
    UINT64_C(0x0000000000000000), UINT64_C(0x0000000000000000),         \
    UINT64_C(0x0000000000000000), UINT64_C(0x0000000000000000),         \
    UINT64_C(0x0000468800880008), UINT64_C(0x102011A200200000),         \
    UINT64_C(0x0058003800200000), UINT64_C(0x2312230211820000) }

#define DPK_PARAM_HQC5_STD                                              \
  { UINT64_C(0x0000E1009583E125), UINT64_C(0x00FFED0F00000123),         \
    UINT64_C(0x000F201D051D205A), UINT64_C(0x00050F0103020100),         \
    UINT64_C(0x5B7C79C82731A731), UINT64_C(0x65577B9647943FF0),         \
    UINT64_C(0xD26173C9479FD720), UINT64_C(0xF31F0C7BD98DB7BA),         \
    UINT64_C(0xF6048D63EF98DBB4), UINT64_C(0xB28D1B2FE80890BF),         \
    UINT64_C(0x30D8BC272F7C4082), UINT64_C(0x000000000000BBC7),         \
    UINT64_C(0x0000468800880008), UINT64_C(0x10201C4500200000),         \
    UINT64_C(0x0060004000200000), UINT64_C(0x385538451C250000) }

/* end of the generated section */

#define DPK_WORDS_OF_BITS(bits) (((uint32_t)(bits) + 63u) / 64u)
#define DPK_HASH_BYTES          32u
#define DPK_KEY_BYTES           32u

/* memory images are little-endian words, so these structs match memory only on a little-endian
   host. They hold uint64_t members alone and have no padding, which the size checks confirm. */
struct dpk_desc {
  uint64_t head;
  uint64_t param_addr;
  uint64_t ek_addr;
  uint64_t dk0_addr;
  uint64_t dk1_addr;
  uint64_t ct_addr;
  uint64_t key0_addr;
  uint64_t key1_addr;
  uint64_t supp_addr;
  uint64_t reserved[7];
};

struct dpk_param {
  uint64_t sizes;
  uint64_t barrett;
  uint64_t code;
  uint64_t domains;
  uint64_t gen_poly[8];
  uint64_t layout_order;
  uint64_t layout_ek;
  uint64_t layout_dk;
  uint64_t layout_ct;
};

struct dpk_cpl {
  uint64_t info;
  uint64_t timing;
};


typedef char dpk_desc_size_check[(sizeof(struct dpk_desc) == DPK_DESC_BYTES) ? 1 : -1];
typedef char dpk_param_size_check[(sizeof(struct dpk_param) == DPK_PARAM_BYTES) ? 1 : -1];
typedef char dpk_cpl_size_check[(sizeof(struct dpk_cpl) == DPK_CPL_BYTES) ? 1 : -1];

#endif
