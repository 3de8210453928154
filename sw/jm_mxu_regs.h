#ifndef JM_MXU_REGS_H
#define JM_MXU_REGS_H

#include <stdint.h>

/* register offsets */
#define JM_REG_ID            0x000u
#define JM_REG_VERSION       0x004u
#define JM_REG_CONFIG0       0x008u
#define JM_REG_CONFIG1       0x00Cu
#define JM_REG_CTRL          0x010u
#define JM_REG_STATUS        0x014u
#define JM_REG_RING_BASE_LO  0x020u
#define JM_REG_RING_BASE_HI  0x024u
#define JM_REG_RING_SIZE     0x028u
#define JM_REG_RING_HEAD     0x02Cu
#define JM_REG_RING_TAIL     0x030u
#define JM_REG_CQ_BASE_LO    0x034u
#define JM_REG_CQ_BASE_HI    0x038u
#define JM_REG_RETIRED       0x03Cu
#define JM_REG_ERR_CAUSE     0x040u
#define JM_REG_ERR_INDEX     0x044u
#define JM_REG_ERR_ADDR_LO   0x048u
#define JM_REG_ERR_ADDR_HI   0x04Cu
#define JM_REG_INT_STATUS    0x050u
#define JM_REG_INT_ENABLE    0x054u
#define JM_REG_CYCLES_LO     0x060u
#define JM_REG_CYCLES_HI     0x064u
#define JM_REG_ACTIVE_LO     0x068u
#define JM_REG_ACTIVE_HI     0x06Cu
#define JM_REG_SEM(i)        (0x080u + 4u * (uint32_t)(i))
#define JM_SEM_COUNT         16u

#define JM_ID_VALUE          0x4A4D5855u
#define JM_VERSION_VALUE     0x00010000u

/* CONFIG0 and CONFIG1 */
#define JM_CONFIG0_ROWS(v)      ((v) & 0xFFu)
#define JM_CONFIG0_COLS(v)      (((v) >> 8) & 0xFFu)
#define JM_CONFIG0_LANES(v)     (((v) >> 16) & 0xFFu)
#define JM_CONFIG1_SPAD_KIB(v)  ((v) & 0xFFFFu)
#define JM_CONFIG1_AXI_BITS(v)  (((v) >> 16) & 0xFFFFu)

/* CTRL */
#define JM_CTRL_ENABLE       (1u << 0)
#define JM_CTRL_ABORT        (1u << 1)
#define JM_CTRL_CLEAR_ERROR  (1u << 2)

/* STATUS */
#define JM_STATUS_BUSY       (1u << 0)
#define JM_STATUS_HALTED     (1u << 1)
#define JM_STATUS_ABORTING   (1u << 2)

/* ring geometry */
#define JM_RING_BASE_ALIGN   64u
#define JM_CQ_BASE_ALIGN     8u
#define JM_RING_LOG2_MIN     1u
#define JM_RING_LOG2_MAX     16u
#define JM_CMD_BYTES         64u
#define JM_RECORD_BYTES      8u

/* INT_STATUS and INT_ENABLE */
#define JM_INT_VECTOR(v)     (1u << (v))
#define JM_INT_ERROR         (1u << 8)
#define JM_INT_ABORT         (1u << 9)

/* opcodes */
#define JM_OP_LOAD           1u
#define JM_OP_STORE          2u
#define JM_OP_MATMUL         3u
#define JM_OP_POSTPROC       4u
#define JM_OP_SEM_WAIT       5u
#define JM_OP_SEM_SIGNAL     6u
#define JM_OP_FENCE          7u
#define JM_OP_INTERRUPT      8u

/* input formats */
#define JM_FMT_INT8          0u
#define JM_FMT_UINT8         1u
#define JM_FMT_E4M3          2u
#define JM_FMT_E5M2          3u
#define JM_FMT_E2M1          4u

/* output formats */
#define JM_OUT_INT32         0u
#define JM_OUT_FP32          1u
#define JM_OUT_BF16          2u
#define JM_OUT_E4M3          3u
#define JM_OUT_E5M2          4u
#define JM_OUT_INT8          5u

/* post-process input formats */
#define JM_PP_IN_INT32       0u
#define JM_PP_IN_UINT32      1u
#define JM_PP_IN_FP32        2u
#define JM_PP_IN_BF16        3u

/* special functions */
#define JM_SFU_NONE          0u
#define JM_SFU_EXP           1u
#define JM_SFU_TANH          2u
#define JM_SFU_SIGMOID       3u
#define JM_SFU_GELU          4u
#define JM_SFU_SILU          5u
#define JM_SFU_RECIP         6u
#define JM_SFU_RSQRT         7u

/* error causes */
#define JM_CAUSE_NONE           0u
#define JM_CAUSE_OPCODE         1u
#define JM_CAUSE_FIELD          2u
#define JM_CAUSE_RANGE          3u
#define JM_CAUSE_READ_SLVERR    4u
#define JM_CAUSE_READ_DECERR    5u
#define JM_CAUSE_WRITE_SLVERR   6u
#define JM_CAUSE_WRITE_DECERR   7u
#define JM_CAUSE_FETCH_SLVERR   8u
#define JM_CAUSE_FETCH_DECERR   9u
#define JM_CAUSE_RECORD_SLVERR  10u
#define JM_CAUSE_RECORD_DECERR  11u

/* completion status */
#define JM_STAT_DONE         0u
#define JM_STAT_FAILED       1u
#define JM_STAT_CANCELLED    2u
#define JM_STAT_ABORTED      3u

/* matmul flags (byte 1) */
#define JM_MM_A_MEM          (1u << 0)
#define JM_MM_B_MEM          (1u << 1)
#define JM_MM_C_MEM          (1u << 2)
#define JM_MM_A_TRANS        (1u << 3)
#define JM_MM_B_TRANS        (1u << 4)
#define JM_MM_A_SCALED       (1u << 5)
#define JM_MM_B_SCALED       (1u << 6)

/* matmul output byte (byte 5) */
#define JM_MM_OUT_FMT(f)     ((f) & 0xFu)
#define JM_MM_OVF_NAN        (1u << 4)
#define JM_MM_CHAN_SCALE     (1u << 5)
#define JM_MM_BIAS           (1u << 6)

/* post-process flags (byte 1) */
#define JM_PP_ROW_MAX        (1u << 0)
#define JM_PP_ROW_SUM        (1u << 1)
#define JM_PP_SUB_EXP        (1u << 2)
#define JM_PP_NORMALIZE      (1u << 3)
#define JM_PP_CHAN_SCALE     (1u << 4)
#define JM_PP_BIAS           (1u << 5)

/* post-process formats (byte 4) and function (byte 5) */
#define JM_PP_FORMATS(in, out) (((in) & 0xFu) | (((out) & 0xFu) << 4))
#define JM_PP_FUNCTION(f)    ((f) & 0xFu)
#define JM_PP_OVF_NAN        (1u << 4)

/* semaphore flags (byte 1) */
#define JM_SEM_MEM_WRITE     (1u << 0)

/*
 * Command layouts, little-endian. The 24-bit and 48-bit matmul fields are
 * unaligned, so that command is given as byte offsets and accessors.
 */
#pragma pack(push, 1)

typedef struct {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t tag;
  uint32_t row_bytes;
  uint64_t mem_addr;
  uint32_t spad_addr;
  uint16_t count1;
  uint16_t count2;
  uint32_t mem_stride1;
  uint32_t mem_stride2;
  uint32_t spad_stride1;
  uint32_t spad_stride2;
  uint8_t  reserved[24];
} jm_cmd_dma_t;

typedef struct {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t tag;
  uint8_t  in_fmt_out_fmt;
  uint8_t  function;
  uint8_t  reserved6[2];
  uint16_t rows_minus1;
  uint16_t cols_minus1;
  uint32_t src_addr;
  uint32_t dst_addr;
  uint32_t src_stride;
  uint32_t dst_stride;
  uint32_t row_value_addr;
  uint32_t red_addr;
  uint32_t vec_addr;
  uint8_t  reserved[24];
} jm_cmd_pp_t;

typedef struct {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t tag;
  uint8_t  sem;
  uint8_t  reserved5[3];
  uint32_t value;
  uint32_t reserved12;
  uint64_t mem_addr;
  uint8_t  reserved[40];
} jm_cmd_sem_t;

typedef struct {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t tag;
  uint8_t  vector;
  uint8_t  reserved[59];
} jm_cmd_misc_t;

typedef struct {
  uint16_t slot;
  uint16_t tag;
  uint8_t  status;
  uint8_t  cause;
  uint16_t reserved;
} jm_record_t;

#pragma pack(pop)

/* matmul byte offsets */
#define JM_MM_OPCODE            0u
#define JM_MM_FLAGS             1u
#define JM_MM_TAG               2u
#define JM_MM_FORMATS           4u
#define JM_MM_OUTPUT            5u
#define JM_MM_FUNCTION          6u
#define JM_MM_M_MINUS1          8u
#define JM_MM_N_MINUS1          10u
#define JM_MM_K_MINUS1          12u
#define JM_MM_BATCH_MINUS1      14u
#define JM_MM_A_ADDR            16u
#define JM_MM_B_ADDR            22u
#define JM_MM_C_ADDR            28u
#define JM_MM_A_STRIDE          34u
#define JM_MM_B_STRIDE          37u
#define JM_MM_C_STRIDE          40u
#define JM_MM_A_BATCH_STRIDE64  43u
#define JM_MM_B_BATCH_STRIDE64  46u
#define JM_MM_C_BATCH_STRIDE64  49u
#define JM_MM_A_SCALE_ADDR      52u
#define JM_MM_B_SCALE_ADDR      55u
#define JM_MM_VEC_ADDR          58u
#define JM_MM_STAGING           61u

static inline void jm_put_le(uint8_t *cmd, unsigned offset, unsigned bytes, uint64_t value)
{
  for (unsigned i = 0; i < bytes; i++) {
    cmd[offset + i] = (uint8_t)(value >> (8u * i));
  }
}

static inline uint64_t jm_get_le(const uint8_t *cmd, unsigned offset, unsigned bytes)
{
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; i++) {
    value |= (uint64_t)cmd[offset + i] << (8u * i);
  }
  return value;
}

/* staging field, base in 64-byte units and size in KiB */
#define JM_MM_STAGING_VALUE(base64, kib) \
  (((uint32_t)(base64) & 0x3FFFu) | (((uint32_t)(kib) & 0x3FFu) << 14))

#endif
