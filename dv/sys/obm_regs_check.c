/* Register header check against the interface specification */

#include <stdio.h>
#include "obm_regs.h"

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

#define FIELD(name, lsb, msb) field(#name, OBM_##name##_SHIFT, OBM_##name##_MASK, lsb, msb)
#define VALUE(name, expected) expect(#name, (unsigned)(name), expected)

int main(void)
{
  printf("checking obm_regs.h\n");

  /* Pages and identity */
  VALUE(OBM_GLOBAL_PAGE, 0x0000u);
  for (unsigned d = 0; d < 8u; d++) expect("OBM_DOMAIN_PAGE(d)", OBM_DOMAIN_PAGE(d), 0x1000u * (d + 1u));
  VALUE(OBM_NUM_DOMAINS, 8u);
  VALUE(OBM_MAX_ARRAYS, 128u);
  VALUE(OBM_ID_VALUE, 0x4F424D31u);

  /* Global page */
  VALUE(OBM_ID, 0x000u);
  VALUE(OBM_CAPS, 0x004u);
  VALUE(OBM_CTRL, 0x008u);
  VALUE(OBM_SLOT_CFG, 0x00Cu);
  VALUE(OBM_STALL_LIMIT, 0x010u);
  VALUE(OBM_SCHED_CFG, 0x014u);
  VALUE(OBM_STATUS, 0x018u);
  VALUE(OBM_TIMESTAMP, 0x01Cu);
  VALUE(OBM_LOG_STATUS, 0x020u);
  VALUE(OBM_LOG_ENTRY0, 0x024u);
  VALUE(OBM_LOG_ENTRY1, 0x028u);
  VALUE(OBM_LOG_POP, 0x02Cu);
  for (unsigned j = 0; j < 4u; j++) {
    expect("OBM_ARRAY_EN(j)", OBM_ARRAY_EN(j), 0x040u + 4u * j);
    expect("OBM_ARRAY_DUE(j)", OBM_ARRAY_DUE(j), 0x050u + 4u * j);
    expect("OBM_ARRAY_INFLIGHT(j)", OBM_ARRAY_INFLIGHT(j), 0x060u + 4u * j);
  }
  for (unsigned k = 0; k < 128u; k++) expect("OBM_ARRAY_STATUS(k)", OBM_ARRAY_STATUS(k), 0x800u + 4u * k);

  /* Domain page */
  VALUE(OBM_DCTRL, 0x000u);
  VALUE(OBM_PERIOD, 0x004u);
  VALUE(OBM_RUN_COUNT, 0x008u);
  VALUE(OBM_ABORT_COUNT, 0x00Cu);
  VALUE(OBM_FAIL_COUNT, 0x010u);
  VALUE(OBM_IRQ_STATUS, 0x014u);
  VALUE(OBM_IRQ_ENABLE, 0x018u);
  VALUE(OBM_DSTATUS, 0x01Cu);
  expect("OBM_DOMAIN_REG(3, OBM_PERIOD)", OBM_DOMAIN_REG(3, OBM_PERIOD), 0x4004u);

  /* Fields */
  FIELD(CAPS_NUM_ARRAYS, 0, 7);
  FIELD(CAPS_EXTENDED_EN, 8, 8);
  FIELD(CAPS_FORCED_SLOT_EN, 9, 9);
  FIELD(CAPS_FAIL_LOG_EN, 10, 10);
  FIELD(CAPS_RADIX, 12, 15);
  FIELD(CAPS_FAIL_LOG_DEPTH, 16, 23);
  FIELD(CTRL_ENABLE, 0, 0);
  FIELD(CTRL_CAP, 8, 12);
  FIELD(SLOT_CFG_FORCE_EN, 0, 0);
  FIELD(SLOT_CFG_FORCE_WAIT, 8, 15);
  FIELD(STALL_LIMIT, 0, 15);
  FIELD(SCHED_CFG_AGE_LIMIT, 0, 7);
  FIELD(SCHED_CFG_PRESCALE, 16, 31);
  FIELD(STATUS_IN_FLIGHT, 0, 7);
  FIELD(STATUS_SETTLING, 8, 8);
  FIELD(LOG_STATUS_COUNT, 0, 4);
  FIELD(LOG_STATUS_OVERFLOW, 8, 8);
  FIELD(LOG_ENTRY0_ARRAY, 0, 6);
  FIELD(LOG_ENTRY0_DOMAIN, 8, 10);
  FIELD(LOG_ENTRY0_ABORTED, 11, 11);
  FIELD(LOG_ENTRY0_FIRST_PAIR, 12, 14);
  FIELD(LOG_ENTRY0_FAIL_MASK, 16, 23);
  FIELD(LOG_ENTRY0_VALID, 31, 31);
  FIELD(LOG_POP_HEAD, 0, 0);
  FIELD(ARRAY_STATUS_STATE, 0, 1);
  FIELD(ARRAY_STATUS_OUTCOME, 2, 3);
  FIELD(ARRAY_STATUS_CAUSE, 4, 6);
  FIELD(ARRAY_STATUS_FAIL_MASK, 8, 15);
  FIELD(ARRAY_STATUS_FIRST_PAIR, 16, 18);
  FIELD(ARRAY_STATUS_STARVED, 19, 19);
  FIELD(ARRAY_STATUS_CONSEC_ABORTS, 20, 27);
  FIELD(ARRAY_STATUS_DOMAIN, 28, 30);
  FIELD(DCTRL_ENABLE, 0, 0);
  FIELD(DCTRL_EXTENDED, 1, 1);
  FIELD(DCTRL_WEIGHT, 8, 12);
  FIELD(DCTRL_STARVE_LIMIT, 16, 23);
  FIELD(IRQ_FAIL, 0, 0);
  FIELD(IRQ_STARVED, 1, 1);
  FIELD(DSTATUS_IN_FLIGHT, 0, 7);

  /* Encodings */
  VALUE(OBM_STATE_IDLE, 0u);
  VALUE(OBM_STATE_RUNNING, 1u);
  VALUE(OBM_STATE_RESTORING, 2u);
  VALUE(OBM_STATE_PARKED, 3u);
  VALUE(OBM_OUTCOME_NONE, 0u);
  VALUE(OBM_OUTCOME_PASS, 1u);
  VALUE(OBM_OUTCOME_FAIL, 2u);
  VALUE(OBM_OUTCOME_ABORTED, 3u);
  VALUE(OBM_CAUSE_NONE, 0u);
  VALUE(OBM_CAUSE_MISSION_WRITE, 1u);
  VALUE(OBM_CAUSE_SOFT, 2u);
  VALUE(OBM_CAUSE_STALLED, 3u);
  VALUE(OBM_CAUSE_MISSION_RESET, 4u);
  VALUE(OBM_CAUSE_BIST_RESET, 5u);
  VALUE(OBM_PAIR_S1B_S1, 0u);
  VALUE(OBM_PAIR_S2_S1, 1u);
  VALUE(OBM_PAIR_S2B_S2, 2u);
  VALUE(OBM_PAIR_S3_S2, 3u);
  VALUE(OBM_PAIR_S4B_S4, 4u);
  VALUE(OBM_PAIR_S5_S4, 5u);
  VALUE(OBM_PAIR_S5B_S5, 6u);
  VALUE(OBM_PAIR_S6_S5, 7u);

  /* Field helpers */
  expect("OBM_FIELD_GET(0x00001F00, CTRL_CAP)", OBM_FIELD_GET(0x00001F00u, CTRL_CAP), 0x1Fu);
  expect("OBM_FIELD_SET(DCTRL_WEIGHT, 16)", OBM_FIELD_SET(DCTRL_WEIGHT, 16), 0x00001000u);

  printf("%d constants checked, %d mismatches\n", checks, failures);
  if (failures != 0) {
    printf("TEST FAILED: obm_regs.h differs from the specification in %d places\n", failures);
    return 1;
  }
  printf("TEST PASSED: obm_regs.h matches the specification\n");
  return 0;
}
