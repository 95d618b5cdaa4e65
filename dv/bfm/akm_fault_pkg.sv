package akm_fault_pkg;

  typedef enum int {
    FaultRequest,
    FaultGrant,
    FaultAccept,
    FaultNotice,
    FaultCredit,
    FaultLinkCrc,
    FaultLinkSource,
    FaultLinkIdle,
    FaultLinkCopy
  } fault_kind_e;

  typedef enum int {
    CreditAny,
    CreditReplyParity,
    CreditReplyEpoch,
    CreditEvery
  } credit_mode_e;

endpackage
