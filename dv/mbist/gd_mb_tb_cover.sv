module gd_mb_tb_cover (
    input logic                                  clk,
    input logic [gd_mb_tb_pkg::COVER_POINTS-1:0] hits
);

  import gd_mb_tb_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  // COVER POINTS
  // One statement each, because the simulator merges the cover statements of a
  // generate loop into one point.
  cover_mode_test :
  cover property (hits[COVER_MODE_TEST]);
  cover_mode_repair :
  cover property (hits[COVER_MODE_REPAIR]);
  cover_mode_verify :
  cover property (hits[COVER_MODE_VERIFY]);
  cover_fast_column :
  cover property (hits[COVER_FAST_COLUMN]);
  cover_fast_row :
  cover property (hits[COVER_FAST_ROW]);
  cover_down :
  cover property (hits[COVER_DOWN]);
  cover_bg_solid :
  cover property (hits[COVER_BG_SOLID]);
  cover_bg_checker :
  cover property (hits[COVER_BG_CHECKER]);
  cover_bg_row_stripe :
  cover property (hits[COVER_BG_ROW_STRIPE]);
  cover_bg_col_stripe :
  cover property (hits[COVER_BG_COL_STRIPE]);
  cover_bg_all :
  cover property (hits[COVER_BG_ALL]);
  cover_builtin :
  cover property (hits[COVER_BUILTIN]);
  cover_user_table :
  cover property (hits[COVER_USER_TABLE]);
  cover_six_ops :
  cover property (hits[COVER_SIX_OPS]);
  cover_pause :
  cover property (hits[COVER_PAUSE]);
  cover_fresh :
  cover property (hits[COVER_FRESH]);
  cover_power_on :
  cover property (hits[COVER_POWER_ON]);
  cover_abort_raw :
  cover property (hits[COVER_ABORT_RAW]);
  cover_abort_verify :
  cover property (hits[COVER_ABORT_VERIFY]);
  cover_abort_pause :
  cover property (hits[COVER_ABORT_PAUSE]);
  cover_abort_gap :
  cover property (hits[COVER_ABORT_GAP]);
  cover_abort_late :
  cover property (hits[COVER_ABORT_LATE]);
  cover_rst_run :
  cover property (hits[COVER_RST_RUN]);
  cover_rst_verify :
  cover property (hits[COVER_RST_VERIFY]);
  cover_rst_pause :
  cover property (hits[COVER_RST_PAUSE]);
  cover_rst_traffic :
  cover property (hits[COVER_RST_TRAFFIC]);
  cover_preset_run :
  cover property (hits[COVER_PRESET_RUN]);
  cover_preset_traffic :
  cover property (hits[COVER_PRESET_TRAFFIC]);
  cover_both_resets :
  cover property (hits[COVER_BOTH_RESETS]);
  cover_dropped :
  cover property (hits[COVER_DROPPED]);
  cover_program_error :
  cover property (hits[COVER_PROGRAM_ERROR]);
  cover_out_no_fail :
  cover property (hits[COVER_OUT_NO_FAIL]);
  cover_out_repaired :
  cover property (hits[COVER_OUT_REPAIRED]);
  cover_out_unrepairable :
  cover property (hits[COVER_OUT_UNREPAIRABLE]);
  cover_verdict_bad :
  cover property (hits[COVER_VERDICT_BAD]);
  cover_run_passed :
  cover property (hits[COVER_RUN_PASSED]);
  cover_run_failed :
  cover property (hits[COVER_RUN_FAILED]);
  cover_fault_stuck :
  cover property (hits[COVER_FAULT_STUCK]);
  cover_fault_transition :
  cover property (hits[COVER_FAULT_TRANSITION]);
  cover_fault_idempotent :
  cover property (hits[COVER_FAULT_IDEMPOTENT]);
  cover_fault_state :
  cover property (hits[COVER_FAULT_STATE]);
  cover_fault_decoder :
  cover property (hits[COVER_FAULT_DECODER]);
  cover_fault_column :
  cover property (hits[COVER_FAULT_COLUMN]);
  cover_fault_dead_row :
  cover property (hits[COVER_FAULT_DEAD_ROW]);
  cover_fault_retention :
  cover property (hits[COVER_FAULT_RETENTION]);
  cover_fault_spare_column :
  cover property (hits[COVER_FAULT_SPARE_COLUMN]);

endmodule
