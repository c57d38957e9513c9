/* Logic BIST register header check against the interface specification */

#include <stdio.h>
#include "obm_lbist_regs.h"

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

#define FIELD(name, lsb, msb) field(#name, OBL_##name##_SHIFT, OBL_##name##_MASK, lsb, msb)
#define VALUE(name, expected) expect(#name, (unsigned)(name), expected)

int main(void)
{
  printf("checking obm_lbist_regs.h\n");

  /* Identity and limits */
  VALUE(OBL_ID_VALUE, 0x4F424C31u);
  VALUE(OBL_MAX_CHAINS, 512u);
  VALUE(OBL_MAX_SHIFT, 4096u);
  VALUE(OBL_MAX_W, 128u);
  VALUE(OBL_MAX_INPUTS, 16u);
  VALUE(OBL_MAX_SIGS, 16u);
  VALUE(OBL_MAX_PATTERNS, 1u << 24);

  /* Register map */
  printf("checking register offsets\n");
  VALUE(OBL_ID, 0x000u);
  VALUE(OBL_CAPS0, 0x004u);
  VALUE(OBL_CAPS1, 0x008u);
  VALUE(OBL_CTRL, 0x00Cu);
  VALUE(OBL_STATUS, 0x010u);
  VALUE(OBL_CFG, 0x014u);
  VALUE(OBL_SHIFT_LEN, 0x018u);
  VALUE(OBL_PATTERNS, 0x01Cu);
  VALUE(OBL_INTERVAL, 0x020u);
  VALUE(OBL_TIMING, 0x024u);
  VALUE(OBL_STREAM_TIMEOUT, 0x028u);
  VALUE(OBL_IRQ_STATUS, 0x02Cu);
  VALUE(OBL_IRQ_ENABLE, 0x030u);
  VALUE(OBL_APPLIED, 0x034u);
  VALUE(OBL_CYCLES, 0x038u);
  VALUE(OBL_CHECKPOINTS, 0x03Cu);
  VALUE(OBL_SESSIONS, 0x040u);
  VALUE(OBL_FAILS, 0x044u);
  VALUE(OBL_ABORTS, 0x048u);
  VALUE(OBL_SEED, 0x050u);
  VALUE(OBL_FAIL_SIG, 0x060u);
  VALUE(OBL_MASK, 0x080u);
  VALUE(OBL_EXP_SIG, 0x100u);
  VALUE(OBL_EXP_SIG_STRIDE, 16u);

  /* Table words at the largest build stay inside their regions */
  printf("checking table words\n");
  for (unsigned w = 0; w < 4u; w++) {
    expect("OBL_SEED_WORD(w)", OBL_SEED_WORD(w), 0x050u + 4u * w);
    expect("OBL_FAIL_SIG_WORD(w)", OBL_FAIL_SIG_WORD(w), 0x060u + 4u * w);
  }
  for (unsigned w = 0; w < 16u; w++) expect("OBL_MASK_WORD(w)", OBL_MASK_WORD(w), 0x080u + 4u * w);
  for (unsigned s = 0; s < 16u; s++) {
    for (unsigned w = 0; w < 4u; w++) {
      expect("OBL_EXP_SIG_WORD(s, w)", OBL_EXP_SIG_WORD(s, w), 0x100u + 16u * s + 4u * w);
    }
  }
  expect("last SEED word below FAIL_SIG", OBL_SEED_WORD(OBL_W_WORDS(128) - 1u) < OBL_FAIL_SIG, 1u);
  expect("last FAIL_SIG word below MASK", OBL_FAIL_SIG_WORD(OBL_W_WORDS(128) - 1u) < OBL_MASK, 1u);
  expect("last MASK word below EXP_SIG", OBL_MASK_WORD(OBL_MASK_WORDS(512) - 1u) < OBL_EXP_SIG, 1u);
  expect("OBL_EXP_SIG_WORD(15, 3)", OBL_EXP_SIG_WORD(15, 3), 0x1FCu);
  expect("OBL_W_WORDS(32)", OBL_W_WORDS(32), 1u);
  expect("OBL_W_WORDS(96)", OBL_W_WORDS(96), 3u);
  expect("OBL_MASK_WORDS(1)", OBL_MASK_WORDS(1), 1u);
  expect("OBL_MASK_WORDS(64)", OBL_MASK_WORDS(64), 2u);
  expect("OBL_MASK_WORDS(65)", OBL_MASK_WORDS(65), 3u);
  expect("OBL_MASK_WORDS(512)", OBL_MASK_WORDS(512), 16u);

  /* Fields */
  printf("checking register fields\n");
  FIELD(CAPS0_NUM_CHAINS, 0u, 9u);
  FIELD(CAPS0_DET_EN, 15u, 15u);
  FIELD(CAPS0_NUM_INPUTS, 16u, 20u);
  FIELD(CAPS0_NUM_SIGS, 24u, 28u);
  FIELD(CAPS1_MAX_SHIFT, 0u, 12u);
  FIELD(CAPS1_RING_W, 16u, 23u);
  FIELD(CAPS1_MISR_W, 24u, 31u);
  FIELD(CTRL_START, 0u, 0u);
  FIELD(CTRL_ABORT, 1u, 1u);
  FIELD(STATUS_BUSY, 0u, 0u);
  FIELD(STATUS_DONE, 1u, 1u);
  FIELD(STATUS_PASS, 2u, 2u);
  FIELD(STATUS_PHASE, 4u, 6u);
  FIELD(STATUS_RESULT, 8u, 10u);
  FIELD(CFG_MODE, 0u, 0u);
  FIELD(CFG_STOP_ON_FAIL, 1u, 1u);
  FIELD(CFG_CAPTURE, 4u, 6u);
  FIELD(CFG_DEAD_PRE, 8u, 11u);
  FIELD(CFG_DEAD_POST, 12u, 15u);
  FIELD(CFG_SHIFT_DIV, 16u, 20u);
  FIELD(CFG_INIT_STEPS, 24u, 27u);
  FIELD(SHIFT_LEN_LEN, 0u, 12u);
  FIELD(PATTERNS_NUM, 0u, 24u);
  FIELD(INTERVAL_NUM, 0u, 24u);
  FIELD(TIMING_SETTLE, 0u, 7u);
  FIELD(TIMING_RESET_CYCLES, 8u, 15u);
  FIELD(TIMING_ACK_TIMEOUT, 16u, 31u);
  FIELD(STREAM_TIMEOUT_LIMIT, 0u, 15u);
  FIELD(APPLIED_NUM, 0u, 24u);
  FIELD(CHECKPOINTS_COMPARED, 0u, 4u);
  FIELD(CHECKPOINTS_FAILED, 8u, 12u);
  FIELD(CHECKPOINTS_FIRST, 16u, 20u);

  /* Largest build values fit their CAPS fields */
  expect("NUM_CHAINS 512 in CAPS0", OBL_FIELD_GET(OBL_FIELD_SET(CAPS0_NUM_CHAINS, 512), CAPS0_NUM_CHAINS), 0x200u);
  expect("NUM_SIGS 16 in CAPS0", OBL_FIELD_GET(OBL_FIELD_SET(CAPS0_NUM_SIGS, 16), CAPS0_NUM_SIGS), 16u);
  expect("NUM_INPUTS 16 in CAPS0", OBL_FIELD_GET(OBL_FIELD_SET(CAPS0_NUM_INPUTS, 16), CAPS0_NUM_INPUTS), 16u);
  expect("MAX_SHIFT 4096 in CAPS1", OBL_FIELD_GET(OBL_FIELD_SET(CAPS1_MAX_SHIFT, 4096), CAPS1_MAX_SHIFT), 4096u);
  expect("MISR_W 128 in CAPS1", OBL_FIELD_GET(OBL_FIELD_SET(CAPS1_MISR_W, 128), CAPS1_MISR_W), 0x80u);
  expect("PATTERNS 2^24 in PATTERNS", OBL_FIELD_GET(OBL_FIELD_SET(PATTERNS_NUM, 1u << 24), PATTERNS_NUM),
         1u << 24);

  /* Phase, result and mode codes */
  printf("checking codes\n");
  VALUE(OBL_PHASE_IDLE, 0u);
  VALUE(OBL_PHASE_CHECK, 1u);
  VALUE(OBL_PHASE_REQUEST, 2u);
  VALUE(OBL_PHASE_SETTLE, 3u);
  VALUE(OBL_PHASE_LOOP, 4u);
  VALUE(OBL_PHASE_STOP, 5u);
  VALUE(OBL_PHASE_RESET, 6u);
  VALUE(OBL_PHASE_RELEASE, 7u);
  VALUE(OBL_RESULT_NONE, 0u);
  VALUE(OBL_RESULT_PASSED, 1u);
  VALUE(OBL_RESULT_FAILED, 2u);
  VALUE(OBL_RESULT_ABORTED, 3u);
  VALUE(OBL_RESULT_CONFIG_ERROR, 4u);
  VALUE(OBL_RESULT_ACK_TIMEOUT, 5u);
  VALUE(OBL_RESULT_ACK_LOST, 6u);
  VALUE(OBL_RESULT_STREAM_ERROR, 7u);
  VALUE(OBL_MODE_PSEUDO_RANDOM, 0u);
  VALUE(OBL_MODE_DETERMINISTIC, 1u);

  /* Interrupt bits, r - 1 for result r */
  printf("checking interrupt bits\n");
  FIELD(IRQ_PASSED, 0u, 0u);
  FIELD(IRQ_FAILED, 1u, 1u);
  FIELD(IRQ_ABORTED, 2u, 2u);
  FIELD(IRQ_CONFIG_ERROR, 3u, 3u);
  FIELD(IRQ_ACK_TIMEOUT, 4u, 4u);
  FIELD(IRQ_ACK_LOST, 5u, 5u);
  FIELD(IRQ_STREAM_ERROR, 6u, 6u);
  VALUE(OBL_IRQ_ALL_MASK, 0x7Fu);
  expect("OBL_IRQ_OF_RESULT(PASSED)", OBL_IRQ_OF_RESULT(OBL_RESULT_PASSED), OBL_IRQ_PASSED_MASK);
  expect("OBL_IRQ_OF_RESULT(FAILED)", OBL_IRQ_OF_RESULT(OBL_RESULT_FAILED), OBL_IRQ_FAILED_MASK);
  expect("OBL_IRQ_OF_RESULT(ABORTED)", OBL_IRQ_OF_RESULT(OBL_RESULT_ABORTED), OBL_IRQ_ABORTED_MASK);
  expect("OBL_IRQ_OF_RESULT(CONFIG_ERROR)", OBL_IRQ_OF_RESULT(OBL_RESULT_CONFIG_ERROR),
         OBL_IRQ_CONFIG_ERROR_MASK);
  expect("OBL_IRQ_OF_RESULT(ACK_TIMEOUT)", OBL_IRQ_OF_RESULT(OBL_RESULT_ACK_TIMEOUT), OBL_IRQ_ACK_TIMEOUT_MASK);
  expect("OBL_IRQ_OF_RESULT(ACK_LOST)", OBL_IRQ_OF_RESULT(OBL_RESULT_ACK_LOST), OBL_IRQ_ACK_LOST_MASK);
  expect("OBL_IRQ_OF_RESULT(STREAM_ERROR)", OBL_IRQ_OF_RESULT(OBL_RESULT_STREAM_ERROR),
         OBL_IRQ_STREAM_ERROR_MASK);

  /* Reset values of the defaults: MODE 0, STOP_ON_FAIL 0, CAPTURE 1, DEAD_PRE 2, DEAD_POST 2,
     SHIFT_DIV 1, INIT_STEPS 0, SHIFT_LEN 64, PATTERNS 256, INTERVAL 64, SETTLE 8,
     RESET_CYCLES 8, ACK_TIMEOUT 1024, STREAM_TIMEOUT 1024 */
  printf("checking reset values\n");
  expect("CFG MODE at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_MODE), 0u);
  expect("CFG STOP_ON_FAIL at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_STOP_ON_FAIL), 0u);
  expect("CFG CAPTURE at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_CAPTURE), 1u);
  expect("CFG DEAD_PRE at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_DEAD_PRE), 2u);
  expect("CFG DEAD_POST at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_DEAD_POST), 2u);
  expect("CFG SHIFT_DIV at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_SHIFT_DIV), 1u);
  expect("CFG INIT_STEPS at reset", OBL_FIELD_GET(OBL_CFG_RESET, CFG_INIT_STEPS), 0u);
  VALUE(OBL_CFG_RESET, (1u << 4) | (2u << 8) | (2u << 12) | (1u << 16));
  VALUE(OBL_SHIFT_LEN_RESET, 64u);
  VALUE(OBL_PATTERNS_RESET, 256u);
  VALUE(OBL_INTERVAL_RESET, 64u);
  expect("TIMING SETTLE at reset", OBL_FIELD_GET(OBL_TIMING_RESET, TIMING_SETTLE), 8u);
  expect("TIMING RESET_CYCLES at reset", OBL_FIELD_GET(OBL_TIMING_RESET, TIMING_RESET_CYCLES), 8u);
  expect("TIMING ACK_TIMEOUT at reset", OBL_FIELD_GET(OBL_TIMING_RESET, TIMING_ACK_TIMEOUT), 1024u);
  VALUE(OBL_TIMING_RESET, 8u | (8u << 8) | (1024u << 16));
  VALUE(OBL_STREAM_TIMEOUT_RESET, 1024u);

  /* The specification leaves the default seed to obm_lbist_pkg, OBL_DEFAULT_SEED
     128'h9E3779B97F4A7C15F39CC0605CEDC835 */
  VALUE(OBL_SEED_RESET_W0, 0x5CEDC835u);
  VALUE(OBL_SEED_RESET_W1, 0xF39CC060u);
  VALUE(OBL_SEED_RESET_W2, 0x7F4A7C15u);
  VALUE(OBL_SEED_RESET_W3, 0x9E3779B9u);

  /* Pattern stream header */
  printf("checking the stream header\n");
  FIELD(HDR_PATTERN, 0u, 15u);
  FIELD(HDR_MASK_FLAG, 16u, 16u);
  FIELD(HDR_RESERVED, 17u, 23u);
  FIELD(HDR_MARKER, 24u, 31u);
  VALUE(OBL_HDR_MARKER_VALUE, 0xB1u);
  VALUE(OBL_HDR_PATTERN_MASK | OBL_HDR_MASK_FLAG_MASK | OBL_HDR_RESERVED_MASK | OBL_HDR_MARKER_MASK,
        0xFFFFFFFFu);
  expect("OBL_HDR_WORD(0, 0)", OBL_HDR_WORD(0, 0), 0xB1000000u);
  expect("OBL_HDR_WORD(5, 1)", OBL_HDR_WORD(5, 1), 0xB1010005u);
  expect("OBL_HDR_WORD(65537, 0)", OBL_HDR_WORD(65537, 0), 0xB1000001u);
  expect("OBL_HDR_WORD(65535, 1)", OBL_HDR_WORD(65535, 1), 0xB101FFFFu);
  expect("OBL_DATA_WORDS(0, 64, 8)", OBL_DATA_WORDS(0, 64, 8), 16u);
  expect("OBL_DATA_WORDS(3, 64, 5)", OBL_DATA_WORDS(3, 64, 5), 11u);
  expect("OBL_DATA_WORDS(15, 4096, 16)", OBL_DATA_WORDS(15, 4096, 16), 2056u);
  expect("OBL_DATA_WORDS(0, 1, 1)", OBL_DATA_WORDS(0, 1, 1), 1u);

  /* Field helpers */
  expect("OBL_FIELD_GET(0x00000700, STATUS_RESULT)", OBL_FIELD_GET(0x00000700u, STATUS_RESULT), 7u);
  expect("OBL_FIELD_SET(CFG_SHIFT_DIV, 16)", OBL_FIELD_SET(CFG_SHIFT_DIV, 16), 16u << 16);

  printf("%d constants checked, %d mismatches\n", checks, failures);
  if (failures != 0) {
    printf("TEST FAILED: obm_lbist_regs.h differs from the specification in %d places\n", failures);
    return 1;
  }
  printf("TEST PASSED: obm_lbist_regs.h matches the specification\n");
  return 0;
}
