#ifndef GD_MBIST_REGS_H
#define GD_MBIST_REGS_H

/* REGISTER OFFSETS */
#define GD_MBIST_ID_OFFSET          0x000u
#define GD_MBIST_CTRL_OFFSET        0x004u
#define GD_MBIST_MODE_OFFSET        0x008u
#define GD_MBIST_SELECT_OFFSET      0x00Cu
#define GD_MBIST_STATUS_OFFSET      0x010u
#define GD_MBIST_ERR_OFFSET         0x014u
#define GD_MBIST_IRQ_EN_OFFSET      0x018u
#define GD_MBIST_IRQ_STATUS_OFFSET  0x01Cu
#define GD_MBIST_ELEM0_OFFSET       0x040u
#define GD_MBIST_ELEM_OFFSET(i)     (GD_MBIST_ELEM0_OFFSET + 4u * (unsigned int)(i))
#define GD_MBIST_ELEMS              16u

/* PER-MEMORY REGISTERS */
/* Memory k, 0 to 7, at GD_MBIST_MEM_BASE + k * GD_MBIST_MEM_STRIDE. Memories at or above NMEM read 0. */
#define GD_MBIST_MEM_BASE               0x100u
#define GD_MBIST_MEM_STRIDE             0x040u
#define GD_MBIST_MEM_MAX                8u
#define GD_MBIST_MEM_RESULT             0x00u
#define GD_MBIST_MEM_FAILS              0x04u
#define GD_MBIST_MEM_FIRST              0x08u
#define GD_MBIST_MEM_FIRST_BITS0        0x0Cu
#define GD_MBIST_MEM_FIRST_BITS1        0x10u
#define GD_MBIST_MEM_SOL_ROWS           0x14u
#define GD_MBIST_MEM_SOL_COLS           0x18u
#define GD_MBIST_MEM_REPAIR_ROWS        0x20u
#define GD_MBIST_MEM_REPAIR_COLS        0x24u
#define GD_MBIST_MEM_OFFSET(k, reg) \
  (GD_MBIST_MEM_BASE + GD_MBIST_MEM_STRIDE * (unsigned int)(k) + GD_MBIST_MEM_##reg)

/* ID */
#define GD_MBIST_ID_VERSION_SHIFT  0u
#define GD_MBIST_ID_VERSION_MASK   0x000000FFu
#define GD_MBIST_ID_NMEM_SHIFT     8u
#define GD_MBIST_ID_NMEM_MASK      0x00000F00u
#define GD_MBIST_ID_ADDR_W_SHIFT   16u
#define GD_MBIST_ID_ADDR_W_MASK    0x000F0000u
#define GD_MBIST_VERSION           0x10u

/* CTRL, write only, reads 0 */
/* A start together with an abort is refused. */
#define GD_MBIST_CTRL_START  0x00000001u
#define GD_MBIST_CTRL_ABORT  0x00000002u

/* MODE, refused while a run is active */
#define GD_MBIST_MODE_MODE_SHIFT  0u
#define GD_MBIST_MODE_MODE_MASK   0x00000003u
#define GD_MBIST_MODE_FAST_ROW    0x00000004u
#define GD_MBIST_MODE_FRESH       0x00000008u
#define GD_MBIST_MODE_BUILTIN     0x00000010u
#define GD_MBIST_MODE_BG_SHIFT    8u
#define GD_MBIST_MODE_BG_MASK     0x00000F00u

#define GD_MBIST_MODE_TEST    0u
#define GD_MBIST_MODE_REPAIR  1u
#define GD_MBIST_MODE_VERIFY  2u

#define GD_MBIST_BG_SOLID          0x1u
#define GD_MBIST_BG_CHECKERBOARD   0x2u
#define GD_MBIST_BG_ROW_STRIPE     0x4u
#define GD_MBIST_BG_COLUMN_STRIPE  0x8u
#define GD_MBIST_BG_ALL            0xFu

/* SELECT, refused while a run is active */
#define GD_MBIST_SELECT_SHIFT  0u
#define GD_MBIST_SELECT_MASK   0x000000FFu

/* STATUS */
#define GD_MBIST_STATUS_BUSY      0x00000001u
#define GD_MBIST_STATUS_STARTED   0x00000002u
#define GD_MBIST_STATUS_DONE      0x00000004u
#define GD_MBIST_STATUS_PASS      0x00000008u
#define GD_MBIST_STATUS_ABORTED   0x00000010u
#define GD_MBIST_STATUS_POWER_ON  0x00000020u
#define GD_MBIST_STATUS_AUTO_RUN  0x00000040u
#define GD_MBIST_STATUS_VERIFY    0x00000080u

/* ERR, write one to clear */
#define GD_MBIST_ERR_PROGRAM     0x00000001u
#define GD_MBIST_ERR_DROP_SHIFT  8u
#define GD_MBIST_ERR_DROP_MASK   0x0000FF00u
#define GD_MBIST_ERR_DROP(k)     (1u << (GD_MBIST_ERR_DROP_SHIFT + (unsigned int)(k)))

/* IRQ_EN and IRQ_STATUS */
#define GD_MBIST_IRQ_DONE     0x00000001u
#define GD_MBIST_IRQ_PROGRAM  0x00000002u
#define GD_MBIST_IRQ_DROP     0x00000004u

/* ELEM0 TO ELEM15, refused while a run is active */
#define GD_MBIST_ELEM_MASK          0x0003FFFFu
#define GD_MBIST_ELEM_KIND_SHIFT    0u
#define GD_MBIST_ELEM_KIND_MASK     0x00000003u
#define GD_MBIST_ELEM_DOWN          0x00000004u
#define GD_MBIST_ELEM_COUNT_SHIFT   3u
#define GD_MBIST_ELEM_COUNT_MASK    0x00000038u
#define GD_MBIST_ELEM_PAUSE_SHIFT   3u
#define GD_MBIST_ELEM_PAUSE_MASK    0x000000F8u
#define GD_MBIST_ELEM_OP_SHIFT(j)   (6u + 2u * (unsigned int)(j))
#define GD_MBIST_ELEM_OPS_MAX       6u
#define GD_MBIST_ELEM_PAUSE_MAX     24u

#define GD_MBIST_KIND_END    0u
#define GD_MBIST_KIND_MARCH  1u
#define GD_MBIST_KIND_PAUSE  2u

/* Operation codes, the write flag in bit 0 and the inverse background in bit 1 */
#define GD_MBIST_OP_WRITE   0x1u
#define GD_MBIST_OP_INVERT  0x2u
#define GD_MBIST_OP_R0      0x0u
#define GD_MBIST_OP_W0      0x1u
#define GD_MBIST_OP_R1      0x2u
#define GD_MBIST_OP_W1      0x3u

#define GD_MBIST_MARCH(down, count, ops) \
  (GD_MBIST_KIND_MARCH | ((down) ? GD_MBIST_ELEM_DOWN : 0u) | \
   (((unsigned int)(count) << GD_MBIST_ELEM_COUNT_SHIFT) & GD_MBIST_ELEM_COUNT_MASK) | \
   (((unsigned int)(ops) << GD_MBIST_ELEM_OP_SHIFT(0)) & GD_MBIST_ELEM_MASK))
#define GD_MBIST_PAUSE(exponent) \
  (GD_MBIST_KIND_PAUSE | \
   (((unsigned int)(exponent) << GD_MBIST_ELEM_PAUSE_SHIFT) & GD_MBIST_ELEM_PAUSE_MASK))

/* Built-in March C-, six elements and an end entry */
#define GD_MBIST_MARCH_C_MINUS_0  0x00049u
#define GD_MBIST_MARCH_C_MINUS_1  0x00311u
#define GD_MBIST_MARCH_C_MINUS_2  0x00191u
#define GD_MBIST_MARCH_C_MINUS_3  0x00315u
#define GD_MBIST_MARCH_C_MINUS_4  0x00195u
#define GD_MBIST_MARCH_C_MINUS_5  0x00009u
#define GD_MBIST_MARCH_C_MINUS_ELEMS  6u

/* MEM_RESULT */
#define GD_MBIST_RESULT_OUTCOME_SHIFT  0u
#define GD_MBIST_RESULT_OUTCOME_MASK   0x00000003u
#define GD_MBIST_RESULT_GOOD           0x00000004u
#define GD_MBIST_RESULT_COMPARED       0x00000008u

#define GD_MBIST_OUTCOME_NONE          0u
#define GD_MBIST_OUTCOME_NO_FAIL       1u
#define GD_MBIST_OUTCOME_REPAIRED      2u
#define GD_MBIST_OUTCOME_UNREPAIRABLE  3u

/* MEM_FAILS, each count saturates */
#define GD_MBIST_FAILS_RAW_SHIFT     0u
#define GD_MBIST_FAILS_RAW_MASK      0x0000FFFFu
#define GD_MBIST_FAILS_VERIFY_SHIFT  16u
#define GD_MBIST_FAILS_VERIFY_MASK   0xFFFF0000u
#define GD_MBIST_FAILS_MAX           65535u

/* MEM_FIRST, the address field holds ADDR_W bits */
#define GD_MBIST_FIRST_ADDR_SHIFT   0u
#define GD_MBIST_FIRST_ADDR_MASK    0x0000FFFFu
#define GD_MBIST_FIRST_OP_SHIFT     16u
#define GD_MBIST_FIRST_OP_MASK      0x00070000u
#define GD_MBIST_FIRST_ENTRY_SHIFT  20u
#define GD_MBIST_FIRST_ENTRY_MASK   0x00F00000u
#define GD_MBIST_FIRST_BG_SHIFT     24u
#define GD_MBIST_FIRST_BG_MASK      0x03000000u
#define GD_MBIST_FIRST_VERIFY       0x10000000u
#define GD_MBIST_FIRST_VALID        0x80000000u

/* MEM_FIRST_BITS1 holds failing bits 37 to 32 */
#define GD_MBIST_FIRST_BITS1_MASK   0x0000003Fu

/* MEM_SOL_ROWS and MEM_REPAIR_ROWS, each row field holds ADDR_W - 2 bits */
#define GD_MBIST_ROWS_ROW0_SHIFT  0u
#define GD_MBIST_ROWS_ROW0_MASK   0x00007FFFu
#define GD_MBIST_ROWS_ROW0_VALID  0x00008000u
#define GD_MBIST_ROWS_ROW1_SHIFT  16u
#define GD_MBIST_ROWS_ROW1_MASK   0x7FFF0000u
#define GD_MBIST_ROWS_ROW1_VALID  0x80000000u

/* MEM_SOL_COLS and MEM_REPAIR_COLS */
/* A write with a valid column above 37, or two valid equal columns, is refused. */
#define GD_MBIST_COLS_COL0_SHIFT  0u
#define GD_MBIST_COLS_COL0_MASK   0x0000003Fu
#define GD_MBIST_COLS_COL0_VALID  0x00000080u
#define GD_MBIST_COLS_COL1_SHIFT  8u
#define GD_MBIST_COLS_COL1_MASK   0x00003F00u
#define GD_MBIST_COLS_COL1_VALID  0x00008000u
#define GD_MBIST_COL_MAX          37u

/* RESET VALUES */
#define GD_MBIST_MODE_RESET         0x00000110u
#define GD_MBIST_SELECT_RESET       0x00000000u
#define GD_MBIST_STATUS_RESET       0x00000020u  /* both domains, a register reset alone keeps bit 5 */
#define GD_MBIST_ERR_RESET          0x00000000u
#define GD_MBIST_IRQ_EN_RESET       0x00000000u
#define GD_MBIST_ELEM_RESET         0x00000000u
#define GD_MBIST_REPAIR_RESET       0x00000000u  /* both domains, a register reset alone keeps the sets */

/* FULL BUILD */
#define GD_MBIST_FULL_NMEM     4u
#define GD_MBIST_FULL_ADDR_W   11u
#define GD_MBIST_FULL_ID       0x000B0410u
#define GD_MBIST_FULL_WORDS    2048u
#define GD_MBIST_FULL_ROWS     512u

/* REDUCED BUILD */
#define GD_MBIST_REDUCED_NMEM    2u
#define GD_MBIST_REDUCED_ADDR_W  5u
#define GD_MBIST_REDUCED_ID      0x00050210u
#define GD_MBIST_REDUCED_WORDS   32u
#define GD_MBIST_REDUCED_ROWS    8u

/* WORD AND COLUMNS */
#define GD_MBIST_DATA_BITS      36u
#define GD_MBIST_PHYS_COLUMNS   38u
#define GD_MBIST_WORDS_PER_ROW  4u

/* FIELD HELPERS */
#define GD_MBIST_FIELD_GET(word, field) \
  (((word) & GD_MBIST_##field##_MASK) >> GD_MBIST_##field##_SHIFT)
#define GD_MBIST_FIELD_SET(field, value) \
  (((unsigned int)(value) << GD_MBIST_##field##_SHIFT) & GD_MBIST_##field##_MASK)

#endif
