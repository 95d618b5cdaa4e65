#include <string.h>

#include "../../sw/akm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ENTRY(name) {#name, name},

static const struct {
  const char *name;
  unsigned value;
} akm_regs_table[] = {
    /* registers */
    ENTRY(AKM_ID)
    ENTRY(AKM_BUILD)
    ENTRY(AKM_CTRL)
    ENTRY(AKM_STATUS)
    ENTRY(AKM_VOQ_LIMIT)
    ENTRY(AKM_IND_ADDR)
    ENTRY(AKM_IND_DATA)
    ENTRY(AKM_IRQ_STATUS)
    ENTRY(AKM_IRQ_ENABLE)
    ENTRY(AKM_CM_MASK)
    ENTRY(AKM_CM_MASK_AUTO)
    ENTRY(AKM_CM_MASK_EFFECTIVE)
    ENTRY(AKM_LINK_THRESHOLD)
    ENTRY(AKM_AUTO_MASK_LIMIT)
    ENTRY(AKM_WATCHDOG_THRESHOLD)
    ENTRY(AKM_RESYNC_TIMEOUT)
    ENTRY(AKM_RESYNC_CTRL)

    /* reset values */
    ENTRY(AKM_ID_VALUE)
    ENTRY(AKM_CTRL_RESET)
    ENTRY(AKM_VOQ_LIMIT_RESET)
    ENTRY(AKM_IND_ADDR_RESET)
    ENTRY(AKM_IRQ_STATUS_RESET)
    ENTRY(AKM_IRQ_ENABLE_RESET)
    ENTRY(AKM_CM_MASK_RESET)
    ENTRY(AKM_LINK_THRESHOLD_RESET)
    ENTRY(AKM_AUTO_MASK_LIMIT_RESET)
    ENTRY(AKM_WATCHDOG_THRESHOLD_RESET)
    ENTRY(AKM_RESYNC_TIMEOUT_RESET)

    /* fields */
    ENTRY(AKM_BUILD_N_SHIFT)
    ENTRY(AKM_BUILD_N_MASK)
    ENTRY(AKM_BUILD_M_SHIFT)
    ENTRY(AKM_BUILD_M_MASK)
    ENTRY(AKM_BUILD_K_SHIFT)
    ENTRY(AKM_BUILD_K_MASK)
    ENTRY(AKM_BUILD_SCHEME_SHIFT)
    ENTRY(AKM_BUILD_SCHEME_MASK)
    ENTRY(AKM_SCHEME_CRRD)
    ENTRY(AKM_SCHEME_CMSD)
    ENTRY(AKM_SCHEME_CRRD_OG)
    ENTRY(AKM_CTRL_ENABLE_SHIFT)
    ENTRY(AKM_CTRL_ENABLE_MASK)
    ENTRY(AKM_CTRL_ITERATIONS_SHIFT)
    ENTRY(AKM_CTRL_ITERATIONS_MASK)
    ENTRY(AKM_STATUS_DRAINED_MASK)
    ENTRY(AKM_VOQ_LIMIT_MASK)
    ENTRY(AKM_IND_ADDR_MASK)
    ENTRY(AKM_IRQ_EVENT_MASK)
    ENTRY(AKM_IRQ_CM_MASKED_MASK)
    ENTRY(AKM_IRQ_THRESHOLD_MASK)
    ENTRY(AKM_IRQ_LOG_OVERFLOW_MASK)
    ENTRY(AKM_CM_MASK_MASK)
    ENTRY(AKM_LINK_THRESHOLD_MASK)
    ENTRY(AKM_AUTO_MASK_LIMIT_MASK)
    ENTRY(AKM_WATCHDOG_THRESHOLD_MASK)
    ENTRY(AKM_RESYNC_TIMEOUT_MASK)
    ENTRY(AKM_RESYNC_TIMEOUT_MIN)
    ENTRY(AKM_RESYNC_INDEX_MASK)
    ENTRY(AKM_RESYNC_SCOPE_SHIFT)
    ENTRY(AKM_RESYNC_SCOPE_MASK)

    /* indirect addresses */
    ENTRY(AKM_IND_SPACE_SHIFT)
    ENTRY(AKM_IND_MODULE_SHIFT)
    ENTRY(AKM_POINTER_SETS)
    ENTRY(AKM_IND_PORT_SHIFT)
    ENTRY(AKM_IND_KIND_SHIFT)
    ENTRY(AKM_IND_LINK_OM_SHIFT)
    ENTRY(AKM_SPACE_INGRESS)
    ENTRY(AKM_SPACE_EGRESS)
    ENTRY(AKM_SPACE_IM_BUFFER)
    ENTRY(AKM_SPACE_OM_BUFFER)
    ENTRY(AKM_SPACE_VOQ)
    ENTRY(AKM_SPACE_MATCHER)
    ENTRY(AKM_SPACE_CENTRAL)
    ENTRY(AKM_SPACE_LINK)
    ENTRY(AKM_SPACE_FAULT)
    ENTRY(AKM_INGRESS_ACCEPTED)
    ENTRY(AKM_INGRESS_LIMIT_DROPS)
    ENTRY(AKM_EGRESS_SENT)
    ENTRY(AKM_EGRESS_SENT_TUSER)
    ENTRY(AKM_EGRESS_BAD_DISCARDED)
    ENTRY(AKM_BUFFER_SBE)
    ENTRY(AKM_BUFFER_DBE)
    ENTRY(AKM_BUFFER_LEAK)
    ENTRY(AKM_VOQ_OCCUPANCY)
    ENTRY(AKM_VOQ_CREDITS)
    ENTRY(AKM_VOQ_IN_FLIGHT)
    ENTRY(AKM_MATCHER_LINK_POINTER)
    ENTRY(AKM_MATCHER_VOQ_POINTER)
    ENTRY(AKM_MATCHER_SLAVE_POINTER)
    ENTRY(AKM_FAULT_COUNTERS)
    ENTRY(AKM_FAULT_LOG)
    ENTRY(AKM_FAULT_MASK_COUNTS)
    ENTRY(AKM_LOG_COUNT)
    ENTRY(AKM_LOG_OVERFLOW)
    ENTRY(AKM_LOG_POP)
    ENTRY(AKM_LOG_ENTRIES)
};

/* value of a numeric definition of the register header, or 0 when it has none by that name */
int akm_regs_lookup(const char *name, unsigned *value) {
  unsigned entries = sizeof(akm_regs_table) / sizeof(akm_regs_table[0]);
  for (unsigned e = 0; e < entries; e++) {
    if (strcmp(akm_regs_table[e].name, name) == 0) {
      *value = akm_regs_table[e].value;
      return 1;
    }
  }
  return 0;
}

/* indirect addresses through the header's own builders */
unsigned akm_regs_ind_ingress(int port, int counter) { return AKM_IND_INGRESS(port, counter); }

unsigned akm_regs_ind_egress(int port, int counter) { return AKM_IND_EGRESS(port, counter); }

unsigned akm_regs_ind_voq(int im, int kind, int voq) { return AKM_IND_VOQ(im, kind, voq); }

unsigned akm_regs_ind_matcher(int set, int im, int kind, int index) {
  return AKM_IND_MATCHER(set, im, kind, index);
}

unsigned akm_regs_ind_central(int set, int cm, int om) { return AKM_IND_CENTRAL(set, cm, om); }

unsigned akm_regs_ind_log(int offset) { return AKM_IND_LOG(offset); }

#ifdef __cplusplus
}
#endif
