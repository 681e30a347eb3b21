// Scheduler types

package lmc_sched_pkg;
  import lmc_pkg::*;

  // Stage-1 register of one entry
  typedef struct packed {
    logic                      row_cand;
    logic                      col_cand;
    logic                      head;
    logic                      act;
    logic                      auto_pre;
    logic                      urgent;
    logic                      qos;
    logic                      odd;
    logic                      fill;
    logic [LMC_BANK_IDX_W-1:0] bank;
    logic [LMC_ROW_W-1:0]      row;
    logic [LMC_COL_W-1:0]      col;
  } lmc_sched_stage_t;

  // Fields that the grant selects to load the issue register
  typedef struct packed {
    logic                      act;
    logic                      auto_pre;
    logic                      fill;
    logic [LMC_BANK_IDX_W-1:0] bank;
    logic [LMC_ROW_W-1:0]      row;
    logic [LMC_COL_W-1:0]      col;
  } lmc_sched_field_t;

  // Bank policy of one entry, decided in stage 1
  typedef struct packed {
    logic col_hold;
    logic pre_veto;
    logic auto_pre;
    logic limit_hold;
    logic limit_closed;
  } lmc_sched_policy_t;

endpackage
