// Bank and bank-group compares of one queue entry against the stage 3 candidates
module tmc_sched_entry_avoid
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
(
  // only the bank fields are compared
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_daddr_t                                i_addr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [NUM_CAND-1:0]                 i_avoid_valid,
  input  logic       [NUM_CAND-1:0][    RANK_W-1:0] i_avoid_rank,
  input  logic       [NUM_CAND-1:0][      BG_W-1:0] i_avoid_bg,
  input  logic       [ NUM_CHK-1:0][BANK_IDX_W-1:0] i_chk_bank,
  input  logic       [ NUM_CHK-1:0]                 i_chk_busy,
  output logic       [ NUM_CHK-1:0]                 o_chk_match,
  output logic                                      o_row_bank_busy,
  output logic                                      o_col_bank_busy,
  output logic                                      o_same_bg,
  output logic                                      o_row_same_bg
);

  logic [BANK_IDX_W-1:0] bank;

  assign bank = bank_index(i_addr);

  // bank of each candidate
  for (genvar k = 0; k < NUM_CHK; k++) begin : g_chk
    assign o_chk_match[k] = bank == i_chk_bank[k];
  end

  assign o_row_bank_busy = (i_chk_busy[CHK_ROW] && o_chk_match[CHK_ROW]) ||
    (i_chk_busy[CHK_ROW2] && o_chk_match[CHK_ROW2]);
  assign o_col_bank_busy = (i_chk_busy[CHK_COL] && o_chk_match[CHK_COL]) ||
    (i_chk_busy[CHK_COL2] && o_chk_match[CHK_COL2]);

  // The column pick avoids the bank groups of both column candidates in stage 3, as either
  // may issue, and the row pick those of both row candidates, which tRRD_L would hold back.
  assign o_same_bg = (i_avoid_valid[0] && i_addr.rank == i_avoid_rank[0] &&
    i_addr.bg == i_avoid_bg[0]) || (i_avoid_valid[1] && i_addr.rank == i_avoid_rank[1] &&
    i_addr.bg == i_avoid_bg[1]);
  assign o_row_same_bg = (i_chk_busy[CHK_ROW] &&
    bank[BANK_IDX_W-1:BA_W] == i_chk_bank[CHK_ROW][BANK_IDX_W-1:BA_W]) ||
    (i_chk_busy[CHK_ROW2] && bank[BANK_IDX_W-1:BA_W] == i_chk_bank[CHK_ROW2][BANK_IDX_W-1:BA_W]);

endmodule
