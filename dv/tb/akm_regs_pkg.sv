package akm_regs_pkg;

  import "DPI-C" function int akm_regs_lookup(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned akm_regs_ind_ingress(
    input int port,
    input int counter
  );
  import "DPI-C" function int unsigned akm_regs_ind_egress(
    input int port,
    input int counter
  );
  import "DPI-C" function int unsigned akm_regs_ind_voq(
    input int im,
    input int kind,
    input int voq
  );
  import "DPI-C" function int unsigned akm_regs_ind_matcher(
    input int set,
    input int im,
    input int kind,
    input int index
  );
  import "DPI-C" function int unsigned akm_regs_ind_central(
    input int set,
    input int cm,
    input int om
  );

  import "DPI-C" function int unsigned akm_regs_ind_log(input int offset);

  // a name missing from the header stops the run, so that a renamed field cannot read as zero
  function automatic int unsigned header_value(string name);
    int unsigned value;
    if (akm_regs_lookup(name, value) == 0) $fatal(1, "register header has no %s", name);
    return value;
  endfunction

  int unsigned AKM_ID = header_value("AKM_ID");
  int unsigned AKM_BUILD = header_value("AKM_BUILD");
  int unsigned AKM_CTRL = header_value("AKM_CTRL");
  int unsigned AKM_STATUS = header_value("AKM_STATUS");
  int unsigned AKM_VOQ_LIMIT = header_value("AKM_VOQ_LIMIT");
  int unsigned AKM_IND_ADDR = header_value("AKM_IND_ADDR");
  int unsigned AKM_IND_DATA = header_value("AKM_IND_DATA");
  int unsigned AKM_IRQ_STATUS = header_value("AKM_IRQ_STATUS");
  int unsigned AKM_IRQ_ENABLE = header_value("AKM_IRQ_ENABLE");
  int unsigned AKM_CM_MASK = header_value("AKM_CM_MASK");
  int unsigned AKM_CM_MASK_AUTO = header_value("AKM_CM_MASK_AUTO");
  int unsigned AKM_CM_MASK_EFFECTIVE = header_value("AKM_CM_MASK_EFFECTIVE");
  int unsigned AKM_LINK_THRESHOLD = header_value("AKM_LINK_THRESHOLD");
  int unsigned AKM_AUTO_MASK_LIMIT = header_value("AKM_AUTO_MASK_LIMIT");
  int unsigned AKM_WATCHDOG_THRESHOLD = header_value("AKM_WATCHDOG_THRESHOLD");
  int unsigned AKM_RESYNC_TIMEOUT = header_value("AKM_RESYNC_TIMEOUT");
  int unsigned AKM_RESYNC_CTRL = header_value("AKM_RESYNC_CTRL");
  int unsigned AKM_ID_VALUE = header_value("AKM_ID_VALUE");
  int unsigned AKM_CTRL_RESET = header_value("AKM_CTRL_RESET");
  int unsigned AKM_VOQ_LIMIT_RESET = header_value("AKM_VOQ_LIMIT_RESET");
  int unsigned AKM_IND_ADDR_RESET = header_value("AKM_IND_ADDR_RESET");
  int unsigned AKM_IRQ_STATUS_RESET = header_value("AKM_IRQ_STATUS_RESET");
  int unsigned AKM_IRQ_ENABLE_RESET = header_value("AKM_IRQ_ENABLE_RESET");
  int unsigned AKM_CM_MASK_RESET = header_value("AKM_CM_MASK_RESET");
  int unsigned AKM_LINK_THRESHOLD_RESET = header_value("AKM_LINK_THRESHOLD_RESET");
  int unsigned AKM_AUTO_MASK_LIMIT_RESET = header_value("AKM_AUTO_MASK_LIMIT_RESET");
  int unsigned AKM_WATCHDOG_THRESHOLD_RESET = header_value("AKM_WATCHDOG_THRESHOLD_RESET");
  int unsigned AKM_RESYNC_TIMEOUT_RESET = header_value("AKM_RESYNC_TIMEOUT_RESET");
  int unsigned AKM_BUILD_N_SHIFT = header_value("AKM_BUILD_N_SHIFT");
  int unsigned AKM_BUILD_N_MASK = header_value("AKM_BUILD_N_MASK");
  int unsigned AKM_BUILD_M_SHIFT = header_value("AKM_BUILD_M_SHIFT");
  int unsigned AKM_BUILD_M_MASK = header_value("AKM_BUILD_M_MASK");
  int unsigned AKM_BUILD_K_SHIFT = header_value("AKM_BUILD_K_SHIFT");
  int unsigned AKM_BUILD_K_MASK = header_value("AKM_BUILD_K_MASK");
  int unsigned AKM_BUILD_SCHEME_SHIFT = header_value("AKM_BUILD_SCHEME_SHIFT");
  int unsigned AKM_BUILD_SCHEME_MASK = header_value("AKM_BUILD_SCHEME_MASK");
  int unsigned AKM_SCHEME_CRRD = header_value("AKM_SCHEME_CRRD");
  int unsigned AKM_SCHEME_CMSD = header_value("AKM_SCHEME_CMSD");
  int unsigned AKM_SCHEME_CRRD_OG = header_value("AKM_SCHEME_CRRD_OG");
  int unsigned AKM_CTRL_ENABLE_SHIFT = header_value("AKM_CTRL_ENABLE_SHIFT");
  int unsigned AKM_CTRL_ENABLE_MASK = header_value("AKM_CTRL_ENABLE_MASK");
  int unsigned AKM_CTRL_ITERATIONS_SHIFT = header_value("AKM_CTRL_ITERATIONS_SHIFT");
  int unsigned AKM_CTRL_ITERATIONS_MASK = header_value("AKM_CTRL_ITERATIONS_MASK");
  int unsigned AKM_STATUS_DRAINED_MASK = header_value("AKM_STATUS_DRAINED_MASK");
  int unsigned AKM_VOQ_LIMIT_MASK = header_value("AKM_VOQ_LIMIT_MASK");
  int unsigned AKM_IND_ADDR_MASK = header_value("AKM_IND_ADDR_MASK");
  int unsigned AKM_IRQ_EVENT_MASK = header_value("AKM_IRQ_EVENT_MASK");
  int unsigned AKM_IRQ_CM_MASKED_MASK = header_value("AKM_IRQ_CM_MASKED_MASK");
  int unsigned AKM_IRQ_THRESHOLD_MASK = header_value("AKM_IRQ_THRESHOLD_MASK");
  int unsigned AKM_IRQ_LOG_OVERFLOW_MASK = header_value("AKM_IRQ_LOG_OVERFLOW_MASK");
  int unsigned AKM_CM_MASK_MASK = header_value("AKM_CM_MASK_MASK");
  int unsigned AKM_LINK_THRESHOLD_MASK = header_value("AKM_LINK_THRESHOLD_MASK");
  int unsigned AKM_AUTO_MASK_LIMIT_MASK = header_value("AKM_AUTO_MASK_LIMIT_MASK");
  int unsigned AKM_WATCHDOG_THRESHOLD_MASK = header_value("AKM_WATCHDOG_THRESHOLD_MASK");
  int unsigned AKM_RESYNC_TIMEOUT_MASK = header_value("AKM_RESYNC_TIMEOUT_MASK");
  int unsigned AKM_RESYNC_TIMEOUT_MIN = header_value("AKM_RESYNC_TIMEOUT_MIN");
  int unsigned AKM_RESYNC_INDEX_MASK = header_value("AKM_RESYNC_INDEX_MASK");
  int unsigned AKM_RESYNC_SCOPE_SHIFT = header_value("AKM_RESYNC_SCOPE_SHIFT");
  int unsigned AKM_RESYNC_SCOPE_MASK = header_value("AKM_RESYNC_SCOPE_MASK");
  int unsigned AKM_IND_SPACE_SHIFT = header_value("AKM_IND_SPACE_SHIFT");
  int unsigned AKM_IND_MODULE_SHIFT = header_value("AKM_IND_MODULE_SHIFT");
  int unsigned AKM_POINTER_SETS = header_value("AKM_POINTER_SETS");
  int unsigned AKM_IND_PORT_SHIFT = header_value("AKM_IND_PORT_SHIFT");
  int unsigned AKM_IND_KIND_SHIFT = header_value("AKM_IND_KIND_SHIFT");
  int unsigned AKM_IND_LINK_OM_SHIFT = header_value("AKM_IND_LINK_OM_SHIFT");
  int unsigned AKM_SPACE_INGRESS = header_value("AKM_SPACE_INGRESS");
  int unsigned AKM_SPACE_EGRESS = header_value("AKM_SPACE_EGRESS");
  int unsigned AKM_SPACE_IM_BUFFER = header_value("AKM_SPACE_IM_BUFFER");
  int unsigned AKM_SPACE_OM_BUFFER = header_value("AKM_SPACE_OM_BUFFER");
  int unsigned AKM_SPACE_VOQ = header_value("AKM_SPACE_VOQ");
  int unsigned AKM_SPACE_MATCHER = header_value("AKM_SPACE_MATCHER");
  int unsigned AKM_SPACE_CENTRAL = header_value("AKM_SPACE_CENTRAL");
  int unsigned AKM_SPACE_LINK = header_value("AKM_SPACE_LINK");
  int unsigned AKM_SPACE_FAULT = header_value("AKM_SPACE_FAULT");
  int unsigned AKM_INGRESS_ACCEPTED = header_value("AKM_INGRESS_ACCEPTED");
  int unsigned AKM_INGRESS_LIMIT_DROPS = header_value("AKM_INGRESS_LIMIT_DROPS");
  int unsigned AKM_EGRESS_SENT = header_value("AKM_EGRESS_SENT");
  int unsigned AKM_EGRESS_SENT_TUSER = header_value("AKM_EGRESS_SENT_TUSER");
  int unsigned AKM_EGRESS_BAD_DISCARDED = header_value("AKM_EGRESS_BAD_DISCARDED");
  int unsigned AKM_BUFFER_SBE = header_value("AKM_BUFFER_SBE");
  int unsigned AKM_BUFFER_DBE = header_value("AKM_BUFFER_DBE");
  int unsigned AKM_BUFFER_LEAK = header_value("AKM_BUFFER_LEAK");
  int unsigned AKM_VOQ_OCCUPANCY = header_value("AKM_VOQ_OCCUPANCY");
  int unsigned AKM_VOQ_CREDITS = header_value("AKM_VOQ_CREDITS");
  int unsigned AKM_VOQ_IN_FLIGHT = header_value("AKM_VOQ_IN_FLIGHT");
  int unsigned AKM_MATCHER_LINK_POINTER = header_value("AKM_MATCHER_LINK_POINTER");
  int unsigned AKM_MATCHER_VOQ_POINTER = header_value("AKM_MATCHER_VOQ_POINTER");
  int unsigned AKM_MATCHER_SLAVE_POINTER = header_value("AKM_MATCHER_SLAVE_POINTER");
  int unsigned AKM_FAULT_COUNTERS = header_value("AKM_FAULT_COUNTERS");
  int unsigned AKM_FAULT_LOG = header_value("AKM_FAULT_LOG");
  int unsigned AKM_FAULT_MASK_COUNTS = header_value("AKM_FAULT_MASK_COUNTS");
  int unsigned AKM_LOG_COUNT = header_value("AKM_LOG_COUNT");
  int unsigned AKM_LOG_OVERFLOW = header_value("AKM_LOG_OVERFLOW");
  int unsigned AKM_LOG_POP = header_value("AKM_LOG_POP");
  int unsigned AKM_LOG_ENTRIES = header_value("AKM_LOG_ENTRIES");
  int unsigned AKM_STATUS_DRAINED_SHIFT = header_value("AKM_STATUS_DRAINED_SHIFT");
  int unsigned AKM_RESYNC_SCOPE_PORT = header_value("AKM_RESYNC_SCOPE_PORT");
  int unsigned AKM_RESYNC_SCOPE_OM = header_value("AKM_RESYNC_SCOPE_OM");
  int unsigned AKM_RESYNC_SCOPE_ALL = header_value("AKM_RESYNC_SCOPE_ALL");
  int unsigned AKM_IND_SET_SHIFT = header_value("AKM_IND_SET_SHIFT");
  int unsigned AKM_IND_POINTER_MODULE_SHIFT = header_value("AKM_IND_POINTER_MODULE_SHIFT");
  int unsigned AKM_INGRESS_CRC_DROPS = header_value("AKM_INGRESS_CRC_DROPS");
  int unsigned AKM_LINK_CRC = header_value("AKM_LINK_CRC");
  int unsigned AKM_LINK_LOST = header_value("AKM_LINK_LOST");
  int unsigned AKM_LINK_UNEXPECTED = header_value("AKM_LINK_UNEXPECTED");
  int unsigned AKM_FAULT_GRANT_PARITY = header_value("AKM_FAULT_GRANT_PARITY");
  int unsigned AKM_FAULT_ACCEPT_MISMATCH = header_value("AKM_FAULT_ACCEPT_MISMATCH");
  int unsigned AKM_FAULT_CREDIT_PARITY = header_value("AKM_FAULT_CREDIT_PARITY");
  int unsigned AKM_FAULT_EVENT_OVERFLOW = header_value("AKM_FAULT_EVENT_OVERFLOW");
  int unsigned AKM_LOG_ENTRY_BASE = header_value("AKM_LOG_ENTRY_BASE");
  int unsigned AKM_LOG_SLOT_SHIFT = header_value("AKM_LOG_SLOT_SHIFT");
  int unsigned AKM_LOG_SLOT_MASK = header_value("AKM_LOG_SLOT_MASK");
  int unsigned AKM_LOG_CODE_SHIFT = header_value("AKM_LOG_CODE_SHIFT");
  int unsigned AKM_LOG_CODE_MASK = header_value("AKM_LOG_CODE_MASK");
  int unsigned AKM_LOG_LOCATION_SHIFT = header_value("AKM_LOG_LOCATION_SHIFT");
  int unsigned AKM_LOG_LOCATION_MASK = header_value("AKM_LOG_LOCATION_MASK");
  int unsigned AKM_LOG_DETAIL_SHIFT = header_value("AKM_LOG_DETAIL_SHIFT");
  int unsigned AKM_LOG_DETAIL_MASK = header_value("AKM_LOG_DETAIL_MASK");
  int unsigned AKM_EV_INGRESS_CRC = header_value("AKM_EV_INGRESS_CRC");
  int unsigned AKM_EV_GRANT_PARITY = header_value("AKM_EV_GRANT_PARITY");
  int unsigned AKM_EV_CREDIT_PARITY = header_value("AKM_EV_CREDIT_PARITY");
  int unsigned AKM_EV_LINK_CRC = header_value("AKM_EV_LINK_CRC");
  int unsigned AKM_EV_LINK_SIDEBAND = header_value("AKM_EV_LINK_SIDEBAND");
  int unsigned AKM_EV_LINK_LOST = header_value("AKM_EV_LINK_LOST");
  int unsigned AKM_EV_LINK_UNEXPECTED = header_value("AKM_EV_LINK_UNEXPECTED");
  int unsigned AKM_EV_RESYNC_TIMEOUT = header_value("AKM_EV_RESYNC_TIMEOUT");
  int unsigned AKM_EV_CM_MASK_AUTO = header_value("AKM_EV_CM_MASK_AUTO");
  int unsigned AKM_EV_CM_THRESHOLD = header_value("AKM_EV_CM_THRESHOLD");

endpackage
