/* Repair register header check against the interface specification */

#include <stdio.h>
#include "obm_repair_regs.h"

static int failures;
static int checks;

/* Compare one constant */
static void expect(const char *name, unsigned value, unsigned expected)
{
  checks++;
  if (value != expected) {
    failures++;
    printf("mismatch: %s is 0x%X, the specification gives 0x%X\n", name, value, expected);
  }
}

/* A field is a contiguous mask starting at its shift */
static void field(const char *name, unsigned shift, unsigned mask, unsigned lsb, unsigned msb)
{
  unsigned expected = (msb == 31u ? 0xFFFFFFFFu : ((1u << (msb + 1u)) - 1u)) & ~((1u << lsb) - 1u);
  char label[96];
  snprintf(label, sizeof label, "%s shift", name);
  expect(label, shift, lsb);
  snprintf(label, sizeof label, "%s mask", name);
  expect(label, mask, expected);
}

#define FIELD(name, lsb, msb) field(#name, OBR_##name##_SHIFT, OBR_##name##_MASK, lsb, msb)
#define VALUE(name, expected) expect(#name, (unsigned)(name), expected)

int main(void)
{
  printf("checking obm_repair_regs.h\n");

  /* Regions and identity */
  VALUE(OBR_REG_BASE, 0x0000u);
  VALUE(OBR_TABLE_BASE, 0x1000u);
  VALUE(OBR_TABLE_STRIDE, 32u);
  for (unsigned k = 0; k < 128u; k++) expect("OBR_TABLE_ROW(k)", OBR_TABLE_ROW(k), 0x1000u + 32u * k);
  expect("OBR_TABLE_ROW(127) + 0x1F", OBR_TABLE_ROW(127) + 0x1Fu, 0x1FFFu);
  VALUE(OBR_MAX_MEMS, 128u);
  VALUE(OBR_ID_VALUE, 0x4F425231u);
  VALUE(OBR_UNLOCK_KEY, 0xC0DEF05Eu);

  /* Register map */
  printf("checking register offsets\n");
  VALUE(OBR_ID, 0x000u);
  VALUE(OBR_CAPS, 0x004u);
  VALUE(OBR_FUSE_CAPS, 0x008u);
  VALUE(OBR_CHAIN_LEN, 0x00Cu);
  VALUE(OBR_STATUS, 0x010u);
  VALUE(OBR_CMD, 0x014u);
  VALUE(OBR_UNLOCK, 0x018u);
  VALUE(OBR_IRQ_STATUS, 0x01Cu);
  VALUE(OBR_IRQ_ENABLE, 0x020u);
  VALUE(OBR_ERR_STATUS, 0x024u);
  VALUE(OBR_FUSE_TIME0, 0x028u);
  VALUE(OBR_FUSE_TIME1, 0x02Cu);
  VALUE(OBR_ANALYSES, 0x030u);
  VALUE(OBR_UNREPAIRABLE, 0x034u);
  VALUE(OBR_STREAM_ERRORS, 0x038u);
  VALUE(OBR_RECORDS, 0x03Cu);
  VALUE(OBR_VERIFY_FAILS, 0x040u);
  VALUE(OBR_CHAIN_LOADS, 0x044u);

  /* Fields */
  printf("checking register fields\n");
  FIELD(CAPS_NUM_MEMS, 0u, 7u);
  FIELD(CAPS_NUM_SLOTS, 8u, 15u);
  FIELD(CAPS_CHAIN_DIV, 16u, 20u);
  FIELD(FUSE_CAPS_FUSE_WORDS, 0u, 15u);
  FIELD(CHAIN_LEN_LEN, 0u, 15u);
  FIELD(STATUS_STATE, 0u, 2u);
  FIELD(STATUS_READY, 3u, 3u);
  FIELD(STATUS_UNLOCKED, 4u, 4u);
  FIELD(STATUS_SLOTS, 8u, 12u);
  FIELD(STATUS_FUSE_NEXT, 16u, 31u);
  FIELD(CMD_CHAIN_LOAD, 0u, 0u);
  FIELD(CMD_PROGRAM, 1u, 1u);
  FIELD(CMD_CLEAR, 2u, 2u);
  FIELD(IRQ_DONE, 0u, 0u);
  FIELD(IRQ_UNREPAIRABLE, 1u, 1u);
  FIELD(IRQ_CHAIN, 2u, 2u);
  FIELD(IRQ_PROGRAM, 3u, 3u);
  FIELD(IRQ_STREAM, 4u, 4u);
  FIELD(IRQ_COMMAND, 5u, 5u);
  VALUE(OBR_IRQ_ALL_MASK, 0x3Fu);
  FIELD(ERR_STREAM_BEGIN_OPEN, 0u, 0u);
  FIELD(ERR_STREAM_BEGIN_FULL, 1u, 1u);
  FIELD(ERR_STREAM_NO_SLOT, 2u, 2u);
  FIELD(ERR_STREAM_RANGE, 3u, 3u);
  FIELD(ERR_CMD_BUSY, 8u, 8u);
  FIELD(ERR_CMD_SLOT_OPEN, 9u, 9u);
  FIELD(ERR_CMD_LOCKED, 10u, 10u);
  FIELD(ERR_CMD_DENIED, 11u, 11u);
  FIELD(ERR_CMD_MULTI, 12u, 12u);
  FIELD(ERR_PGM_FULL, 16u, 16u);
  FIELD(ERR_PGM_NOT_BLANK, 17u, 17u);
  FIELD(ERR_PGM_DENIED, 18u, 18u);
  FIELD(ERR_CHAIN_PASS1, 24u, 24u);
  FIELD(ERR_CHAIN_PASS2, 25u, 25u);
  VALUE(OBR_ERR_STREAM_ALL_MASK, (1u << 0) | (1u << 1) | (1u << 2) | (1u << 3));
  VALUE(OBR_ERR_CMD_ALL_MASK, (1u << 8) | (1u << 9) | (1u << 10) | (1u << 11) | (1u << 12));
  VALUE(OBR_ERR_PGM_ALL_MASK, (1u << 16) | (1u << 17) | (1u << 18));
  VALUE(OBR_ERR_CHAIN_ALL_MASK, (1u << 24) | (1u << 25));
  FIELD(FUSE_TIME0_READ, 0u, 7u);
  FIELD(FUSE_TIME0_SETUP, 8u, 15u);
  FIELD(FUSE_TIME0_HOLD, 16u, 23u);
  FIELD(FUSE_TIME0_GAP, 24u, 31u);
  FIELD(FUSE_TIME1_PULSE, 0u, 15u);
  FIELD(FUSE_TIME1_RETRY, 16u, 19u);

  /* Values and reset values */
  printf("checking values\n");
  VALUE(OBR_STATE_BOOT, 0u);
  VALUE(OBR_STATE_IDLE, 1u);
  VALUE(OBR_STATE_CHAIN_LOAD, 2u);
  VALUE(OBR_STATE_PROGRAM, 3u);
  VALUE(OBR_FUSE_TIME0_RESET, (12u << 0) | (4u << 8) | (4u << 16) | (4u << 24));
  VALUE(OBR_FUSE_TIME1_RESET, (64u << 0) | (2u << 16));
  expect("FUSE_TIME0 READ at reset", OBR_FIELD_GET(OBR_FUSE_TIME0_RESET, FUSE_TIME0_READ), 12u);
  expect("FUSE_TIME0 SETUP at reset", OBR_FIELD_GET(OBR_FUSE_TIME0_RESET, FUSE_TIME0_SETUP), 4u);
  expect("FUSE_TIME0 HOLD at reset", OBR_FIELD_GET(OBR_FUSE_TIME0_RESET, FUSE_TIME0_HOLD), 4u);
  expect("FUSE_TIME0 GAP at reset", OBR_FIELD_GET(OBR_FUSE_TIME0_RESET, FUSE_TIME0_GAP), 4u);
  expect("FUSE_TIME1 PULSE at reset", OBR_FIELD_GET(OBR_FUSE_TIME1_RESET, FUSE_TIME1_PULSE), 64u);
  expect("FUSE_TIME1 RETRY at reset", OBR_FIELD_GET(OBR_FUSE_TIME1_RESET, FUSE_TIME1_RETRY), 2u);

  /* Table window */
  printf("checking the table window\n");
  VALUE(OBR_WIN_STATE, 0x00u);
  VALUE(OBR_WIN_ROW0, 0x04u);
  VALUE(OBR_WIN_ROW1, 0x08u);
  VALUE(OBR_WIN_IO0, 0x0Cu);
  VALUE(OBR_WIN_IO1, 0x10u);
  expect("OBR_WIN_REG(5, OBR_WIN_IO1)", OBR_WIN_REG(5, OBR_WIN_IO1), 0x1000u + 32u * 5u + 0x10u);
  FIELD(WIN_STATE_STATE, 0u, 2u);
  FIELD(WIN_SPARE_ADDR, 0u, 13u);
  FIELD(WIN_SPARE_FUSED, 29u, 29u);
  FIELD(WIN_SPARE_IN_MEM, 30u, 30u);
  FIELD(WIN_SPARE_EN, 31u, 31u);
  VALUE(OBR_ROW_NOT_ANALYZED, 0u);
  VALUE(OBR_ROW_CLEAN, 1u);
  VALUE(OBR_ROW_PENDING, 2u);
  VALUE(OBR_ROW_LOADED, 3u);
  VALUE(OBR_ROW_UNREPAIRABLE, 4u);

  /* Fuse record */
  printf("checking the fuse record\n");
  FIELD(REC_KIND, 0u, 1u);
  FIELD(REC_MEM, 2u, 8u);
  FIELD(REC_INDEX, 9u, 9u);
  FIELD(REC_ADDR, 10u, 23u);
  FIELD(REC_CHECK, 24u, 29u);
  FIELD(REC_COMMIT, 30u, 31u);
  VALUE(OBR_REC_DATA_MASK, 0x00FFFFFFu);
  VALUE(OBR_REC_KIND_ROW, 1u);
  VALUE(OBR_REC_KIND_IO, 2u);

  /* Field helpers */
  expect("OBR_FIELD_GET(0x00001F00, STATUS_SLOTS)", OBR_FIELD_GET(0x00001F00u, STATUS_SLOTS), 0x1Fu);
  expect("OBR_FIELD_SET(REC_MEM, 127)", OBR_FIELD_SET(REC_MEM, 127), 127u << 2);

  printf("%d constants checked, %d mismatches\n", checks, failures);
  if (failures != 0) {
    printf("TEST FAILED: obm_repair_regs.h differs from the specification in %d places\n", failures);
    return 1;
  }
  printf("TEST PASSED: obm_repair_regs.h matches the specification\n");
  return 0;
}
