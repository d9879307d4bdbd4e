/* ============================================================================
 * regs_dpi.c : register header values for the testbench
 * ============================================================================ */

#include <string.h>

#include "../../../sw/hep_regs.h"

struct entry {
  const char *name;
  unsigned long long value;
};

#define ENTRY(name) {#name, (unsigned long long)(name)}

static const struct entry entries[] = {
  ENTRY(HEP_PF_GLOBAL),      ENTRY(HEP_PF_MAILBOX),   ENTRY(HEP_PF_XLATE),
  ENTRY(HEP_PF_INVAL),       ENTRY(HEP_PF_QUEUE),     ENTRY(HEP_PF_QMAP),
  ENTRY(HEP_PF_FAULTQ),      ENTRY(HEP_PF_FLOW),      ENTRY(HEP_PF_INSTMAP),
  ENTRY(HEP_PF_DEFACT),      ENTRY(HEP_PF_ACL),       ENTRY(HEP_PF_STATS),
  ENTRY(HEP_PF_CPL),         ENTRY(HEP_PF_DMA_RX),    ENTRY(HEP_PF_DMA_TX),
  ENTRY(HEP_PF_PORT0),       ENTRY(HEP_PF_PORT1),     ENTRY(HEP_PF_MSIX_TABLE),
  ENTRY(HEP_PF_MSIX_PBA),    ENTRY(HEP_VF_MAILBOX),   ENTRY(HEP_VF_FLOW),
  ENTRY(HEP_VF_QUEUE),       ENTRY(HEP_VF_MSIX_TABLE), ENTRY(HEP_VF_MSIX_PBA),
  ENTRY(HEP_RX_BASE),        ENTRY(HEP_RX_CTRL),      ENTRY(HEP_RX_HEAD),
  ENTRY(HEP_RX_TAIL),        ENTRY(HEP_TX_BASE),      ENTRY(HEP_TX_CTRL),
  ENTRY(HEP_TX_HEAD),        ENTRY(HEP_TX_TAIL),      ENTRY(HEP_QUEUE_STRIDE),
  ENTRY(HEP_NUM_VF),         ENTRY(HEP_NUM_QUEUE_PAIRS), ENTRY(HEP_PF_VECTORS),
  ENTRY(HEP_VF_VECTORS),     ENTRY(HEP_NUM_COUNTERS), ENTRY(HEP_PF_BAR0_SIZE),
  ENTRY(HEP_VF_BAR0_SIZE),   ENTRY(HEP_ID_VALUE),     ENTRY(HEP_PF_IRQ_MOD),
  ENTRY(HEP_VF_IRQ_MOD),     ENTRY(HEP_IRQ_MOD_TICK_CYCLES),
};

/* Some simulators compile this file as C++, so the DPI name stays a C name */
#ifdef __cplusplus
extern "C"
#endif
int hep_header_value(const char *name, unsigned long long *value)
{
  for (unsigned i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) {
      *value = entries[i].value;
      return 1;
    }
  }
  return 0;
}
