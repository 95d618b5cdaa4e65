#ifndef AKM_REGS_H
#define AKM_REGS_H

/* apb registers */
#define AKM_ID                          0x000
#define AKM_BUILD                       0x004
#define AKM_CTRL                        0x008
#define AKM_STATUS                      0x00C
#define AKM_VOQ_LIMIT                   0x010
#define AKM_IND_ADDR                    0x020
#define AKM_IND_DATA                    0x024
#define AKM_IRQ_STATUS                  0x030
#define AKM_IRQ_ENABLE                  0x034
#define AKM_CM_MASK                     0x080
#define AKM_CM_MASK_AUTO                0x084
#define AKM_CM_MASK_EFFECTIVE           0x088
#define AKM_LINK_THRESHOLD              0x08C
#define AKM_AUTO_MASK_LIMIT             0x090
#define AKM_WATCHDOG_THRESHOLD          0x094
#define AKM_RESYNC_TIMEOUT              0x098
#define AKM_RESYNC_CTRL                 0x09C

/* reset values */
#define AKM_ID_VALUE                    0x414B4D01
#define AKM_CTRL_RESET                  0x00000031
#define AKM_VOQ_LIMIT_RESET             0x00000080
#define AKM_IND_ADDR_RESET              0x00000000
#define AKM_IRQ_STATUS_RESET            0x00000000
#define AKM_IRQ_ENABLE_RESET            0x00000000
#define AKM_CM_MASK_RESET               0x00000000
#define AKM_LINK_THRESHOLD_RESET        0x00000010
#define AKM_AUTO_MASK_LIMIT_RESET       0x00000001
#define AKM_WATCHDOG_THRESHOLD_RESET    0x00000400
#define AKM_RESYNC_TIMEOUT_RESET        0x00000010

/* BUILD fields */
#define AKM_BUILD_N_SHIFT               0
#define AKM_BUILD_N_MASK                0x0000000F
#define AKM_BUILD_M_SHIFT               4
#define AKM_BUILD_M_MASK                0x000000F0
#define AKM_BUILD_K_SHIFT               8
#define AKM_BUILD_K_MASK                0x00000F00
#define AKM_BUILD_SCHEME_SHIFT          12
#define AKM_BUILD_SCHEME_MASK           0x00003000
#define AKM_SCHEME_CRRD                 0x0
#define AKM_SCHEME_CMSD                 0x1
#define AKM_SCHEME_CRRD_OG              0x2

/* CTRL fields */
#define AKM_CTRL_ENABLE_SHIFT           0
#define AKM_CTRL_ENABLE_MASK            0x00000001
#define AKM_CTRL_ITERATIONS_SHIFT       4
#define AKM_CTRL_ITERATIONS_MASK        0x00000030

/* STATUS fields */
#define AKM_STATUS_DRAINED_SHIFT        0
#define AKM_STATUS_DRAINED_MASK         0x00000001

/* VOQ_LIMIT fields */
#define AKM_VOQ_LIMIT_SHIFT             0
#define AKM_VOQ_LIMIT_MASK              0x000003FF

/* IND_ADDR fields */
#define AKM_IND_ADDR_SHIFT              0
#define AKM_IND_ADDR_MASK               0x0000FFFF

/* IRQ_STATUS and IRQ_ENABLE fields */
#define AKM_IRQ_EVENT_SHIFT             0
#define AKM_IRQ_EVENT_MASK              0x00000001
#define AKM_IRQ_CM_MASKED_SHIFT         1
#define AKM_IRQ_CM_MASKED_MASK          0x00000002
#define AKM_IRQ_THRESHOLD_SHIFT         2
#define AKM_IRQ_THRESHOLD_MASK          0x00000004
#define AKM_IRQ_LOG_OVERFLOW_SHIFT      3
#define AKM_IRQ_LOG_OVERFLOW_MASK       0x00000008

/* CM_MASK, CM_MASK_AUTO and CM_MASK_EFFECTIVE fields, bit r for CM r */
#define AKM_CM_MASK_SHIFT               0
#define AKM_CM_MASK_MASK                0x000000FF

/* threshold and limit fields */
#define AKM_LINK_THRESHOLD_SHIFT        0
#define AKM_LINK_THRESHOLD_MASK         0x0000FFFF
#define AKM_AUTO_MASK_LIMIT_SHIFT       0
#define AKM_AUTO_MASK_LIMIT_MASK        0x0000000F
#define AKM_WATCHDOG_THRESHOLD_SHIFT    0
#define AKM_WATCHDOG_THRESHOLD_MASK     0x0000FFFF
#define AKM_RESYNC_TIMEOUT_SHIFT        0
#define AKM_RESYNC_TIMEOUT_MASK         0x000000FF
#define AKM_RESYNC_TIMEOUT_MIN          8

/* RESYNC_CTRL fields */
#define AKM_RESYNC_INDEX_SHIFT          0
#define AKM_RESYNC_INDEX_MASK           0x0000003F
#define AKM_RESYNC_SCOPE_SHIFT          8
#define AKM_RESYNC_SCOPE_MASK           0x00000300
#define AKM_RESYNC_SCOPE_PORT           0x0
#define AKM_RESYNC_SCOPE_OM             0x1
#define AKM_RESYNC_SCOPE_ALL            0x2

/* indirect address, common part */
#define AKM_IND_SPACE_SHIFT             12
#define AKM_IND_SPACE_MASK              0xF000
#define AKM_IND_MODULE_SHIFT            8
#define AKM_IND_MODULE_MASK             0x0F00

/* spaces 6 and 7, pointer set and module */
#define AKM_IND_SET_SHIFT               11
#define AKM_IND_SET_MASK                0x0800
#define AKM_IND_POINTER_MODULE_SHIFT    8
#define AKM_IND_POINTER_MODULE_MASK     0x0700
#define AKM_POINTER_SETS                2

/* indirect spaces */
#define AKM_SPACE_INGRESS               0x1
#define AKM_SPACE_EGRESS                0x2
#define AKM_SPACE_IM_BUFFER             0x3
#define AKM_SPACE_OM_BUFFER             0x4
#define AKM_SPACE_VOQ                   0x5
#define AKM_SPACE_MATCHER               0x6
#define AKM_SPACE_CENTRAL               0x7
#define AKM_SPACE_LINK                  0x8
#define AKM_SPACE_FAULT                 0x9

/* space 1 ingress and space 2 egress */
#define AKM_IND_PORT_SHIFT              6
#define AKM_IND_PORT_MASK               0x0FC0
#define AKM_IND_COUNTER_SHIFT           0
#define AKM_IND_COUNTER_MASK            0x003F
#define AKM_INGRESS_ACCEPTED            0x0
#define AKM_INGRESS_FRAMING_DROPS       0x1
#define AKM_INGRESS_PARITY_DROPS        0x2
#define AKM_INGRESS_CRC_DROPS           0x3
#define AKM_INGRESS_DEST_DROPS          0x4
#define AKM_INGRESS_LIMIT_DROPS         0x5
#define AKM_EGRESS_SENT                 0x0
#define AKM_EGRESS_SENT_TUSER           0x1
#define AKM_EGRESS_BAD_DISCARDED        0x2

/* spaces 3 and 4 buffers */
#define AKM_IND_BUFFER_COUNTER_SHIFT    0
#define AKM_IND_BUFFER_COUNTER_MASK     0x000F
#define AKM_BUFFER_SBE                  0x0
#define AKM_BUFFER_DBE                  0x1
#define AKM_BUFFER_LEAK                 0x2

/* spaces 5 voq and 6 matcher */
#define AKM_IND_KIND_SHIFT              6
#define AKM_IND_KIND_MASK               0x00C0
#define AKM_IND_INDEX_SHIFT             0
#define AKM_IND_INDEX_MASK              0x003F
#define AKM_VOQ_OCCUPANCY               0x0
#define AKM_VOQ_CREDITS                 0x1
#define AKM_VOQ_IN_FLIGHT               0x2
#define AKM_MATCHER_LINK_POINTER        0x0
#define AKM_MATCHER_VOQ_POINTER         0x1
#define AKM_MATCHER_SLAVE_POINTER       0x2

/* space 7 central */
#define AKM_IND_OUTPUT_SHIFT            0
#define AKM_IND_OUTPUT_MASK             0x0007

/* space 8 link */
#define AKM_IND_LINK_OM_SHIFT           4
#define AKM_IND_LINK_OM_MASK            0x00F0
#define AKM_IND_LINK_KIND_SHIFT         0
#define AKM_IND_LINK_KIND_MASK          0x000F
#define AKM_LINK_CRC                    0x0
#define AKM_LINK_SIDEBAND               0x1
#define AKM_LINK_LOST                   0x2
#define AKM_LINK_UNEXPECTED             0x3

/* space 9 fault */
#define AKM_FAULT_COUNTERS              0x0
#define AKM_FAULT_LOG                   0x1
#define AKM_FAULT_MASK_COUNTS           0x2
#define AKM_FAULT_REQUEST_PARITY        0x00
#define AKM_FAULT_GRANT_PARITY          0x01
#define AKM_FAULT_ACCEPT_PARITY         0x02
#define AKM_FAULT_ACCEPT_MISMATCH       0x03
#define AKM_FAULT_NOTICE_PARITY         0x04
#define AKM_FAULT_CREDIT_PARITY         0x05
#define AKM_FAULT_EVENT_OVERFLOW        0x06
#define AKM_LOG_COUNT                   0x00
#define AKM_LOG_OVERFLOW                0x01
#define AKM_LOG_POP                     0x02
#define AKM_LOG_ENTRY_BASE              0x40
#define AKM_LOG_ENTRIES                 64
#define AKM_LOG_SLOT_SHIFT              0
#define AKM_LOG_SLOT_MASK               0x0000FFFF
#define AKM_LOG_CODE_SHIFT              16
#define AKM_LOG_CODE_MASK               0x003F0000
#define AKM_LOG_LOCATION_SHIFT          22
#define AKM_LOG_LOCATION_MASK           0xFFC00000
#define AKM_LOG_DETAIL_SHIFT            0
#define AKM_LOG_DETAIL_MASK             0x0000FFFF

/* event codes in log entries */
#define AKM_EV_INGRESS_FRAMING          0x01
#define AKM_EV_INGRESS_PARITY           0x02
#define AKM_EV_INGRESS_CRC              0x03
#define AKM_EV_INGRESS_DEST             0x04
#define AKM_EV_INGRESS_LIMIT            0x05
#define AKM_EV_BUFFER_SBE               0x08
#define AKM_EV_BUFFER_DBE               0x09
#define AKM_EV_BUFFER_DOUBLE_ALLOC      0x0A
#define AKM_EV_BUFFER_DOUBLE_FREE       0x0B
#define AKM_EV_BUFFER_CONSERVATION      0x0C
#define AKM_EV_BUFFER_EMPTY_READ        0x0D
#define AKM_EV_REQUEST_PARITY           0x10
#define AKM_EV_GRANT_PARITY             0x11
#define AKM_EV_ACCEPT_PARITY            0x12
#define AKM_EV_ACCEPT_MISMATCH          0x13
#define AKM_EV_NOTICE_PARITY            0x14
#define AKM_EV_CREDIT_PARITY            0x15
#define AKM_EV_LINK_CRC                 0x18
#define AKM_EV_LINK_SIDEBAND            0x19
#define AKM_EV_LINK_LOST                0x1A
#define AKM_EV_LINK_UNEXPECTED          0x1B
#define AKM_EV_LINK_POISON              0x1C
#define AKM_EV_EGRESS_BAD_CELL          0x1D
#define AKM_EV_WATCHDOG                 0x20
#define AKM_EV_RESYNC_START             0x21
#define AKM_EV_RESYNC_TIMEOUT           0x22
#define AKM_EV_CM_MASK_AUTO             0x23
#define AKM_EV_CM_THRESHOLD             0x24

/* indirect address builders */
#define AKM_IND(space, module, low) \
  ((((space) << 12) & 0xF000) | (((module) << 8) & 0x0F00) | ((low) & 0x00FF))
#define AKM_IND_INGRESS(port, counter) \
  ((AKM_SPACE_INGRESS << 12) | (((port) << 6) & 0x0FC0) | ((counter) & 0x003F))
#define AKM_IND_EGRESS(port, counter) \
  ((AKM_SPACE_EGRESS << 12) | (((port) << 6) & 0x0FC0) | ((counter) & 0x003F))
#define AKM_IND_IM_BUFFER(im, counter) AKM_IND(AKM_SPACE_IM_BUFFER, im, (counter) & 0x0F)
#define AKM_IND_OM_BUFFER(om, counter) AKM_IND(AKM_SPACE_OM_BUFFER, om, (counter) & 0x0F)
#define AKM_IND_VOQ(im, kind, voq) \
  AKM_IND(AKM_SPACE_VOQ, im, (((kind) << 6) & 0xC0) | ((voq) & 0x3F))
#define AKM_IND_POINTER(space, set, module, low) \
  ((((space) << 12) & 0xF000) | (((set) << 11) & 0x0800) | (((module) << 8) & 0x0700) | \
   ((low) & 0x00FF))
#define AKM_IND_MATCHER(set, im, kind, index) \
  AKM_IND_POINTER(AKM_SPACE_MATCHER, set, im, (((kind) << 6) & 0xC0) | ((index) & 0x3F))
#define AKM_IND_CENTRAL(set, cm, om) AKM_IND_POINTER(AKM_SPACE_CENTRAL, set, cm, (om) & 0x07)
#define AKM_IND_LINK(cm, om, kind) \
  AKM_IND(AKM_SPACE_LINK, cm, (((om) << 4) & 0xF0) | ((kind) & 0x0F))
#define AKM_IND_FAULT_COUNTER(class) AKM_IND(AKM_SPACE_FAULT, AKM_FAULT_COUNTERS, (class) & 0x0F)
#define AKM_IND_LOG(offset) AKM_IND(AKM_SPACE_FAULT, AKM_FAULT_LOG, offset)
#define AKM_IND_MASK_COUNT(cm) AKM_IND(AKM_SPACE_FAULT, AKM_FAULT_MASK_COUNTS, (cm) & 0x07)
#define AKM_RESYNC(scope, index) \
  ((((scope) << 8) & AKM_RESYNC_SCOPE_MASK) | ((index) & AKM_RESYNC_INDEX_MASK))
#define AKM_IND_LOG_ENTRY(entry, word) \
  AKM_IND_LOG(AKM_LOG_ENTRY_BASE + (((entry) & 0x3F) << 1) + ((word) & 0x1))

#endif
