// =============================================================================
// bgw_collect_pkg.sv
// Collection bank states
// =============================================================================

package bgw_collect_pkg;

  localparam int unsigned NumBanks = 2;

  typedef enum logic [1:0] {
    BankFree    = 2'd0,
    BankPending = 2'd1,
    BankOpen    = 2'd2,
    BankFrozen  = 2'd3
  } bgw_bank_state_e;

endpackage
