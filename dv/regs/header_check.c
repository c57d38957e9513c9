/* Register header compile check */

#include <stdio.h>

#include "obm_regs.h"

/* Global page */
_Static_assert(OBM_ID == 0x000u, "ID offset");
_Static_assert(OBM_CTRL == 0x008u, "CTRL offset");
_Static_assert(OBM_LOG_POP == 0x02Cu, "LOG_POP offset");
_Static_assert(OBM_ARRAY_EN(3) == 0x04Cu, "ARRAY_EN offset");
_Static_assert(OBM_ARRAY_DUE(1) == 0x054u, "ARRAY_DUE offset");
_Static_assert(OBM_ARRAY_INFLIGHT(2) == 0x068u, "ARRAY_INFLIGHT offset");
_Static_assert(OBM_ARRAY_STATUS(127) == 0x9FCu, "ARRAY_STATUS offset");

/* Domain pages */
_Static_assert(OBM_DOMAIN_PAGE(0) == 0x1000u, "first domain page");
_Static_assert(OBM_DOMAIN_REG(7, OBM_DSTATUS) == 0x801Cu, "last domain register");
_Static_assert(OBM_DOMAIN_REG(2, OBM_IRQ_STATUS) == 0x3014u, "IRQ_STATUS address");

/* Fields */
_Static_assert(OBM_FIELD_SET(CTRL_CAP, 16) == 0x1000u, "CAP field");
_Static_assert(OBM_FIELD_GET(0x12345678u, ARRAY_STATUS_CONSEC_ABORTS) == 0x23u, "CONSEC_ABORTS field");
_Static_assert(OBM_FIELD_GET(0x70000000u, ARRAY_STATUS_DOMAIN) == 7u, "DOMAIN field");
_Static_assert((OBM_LOG_ENTRY0_VALID_MASK >> OBM_LOG_ENTRY0_VALID_SHIFT) == 1u, "VALID field");

int main(void) {
  unsigned status = OBM_FIELD_SET(ARRAY_STATUS_STATE, OBM_STATE_PARKED) |
                    OBM_FIELD_SET(ARRAY_STATUS_CAUSE, OBM_CAUSE_STALLED);
  if (OBM_FIELD_GET(status, ARRAY_STATUS_CAUSE) != OBM_CAUSE_STALLED) {
    printf("TEST FAILED: field round trip\n");
    return 1;
  }
  printf("TEST PASSED: register header compiles and matches the map\n");
  return 0;
}
