// Previous-cycle correction of the soon bits of every bank
//
// The timing engine's soon bits lack the commands of the previous cycle, as its masks do, while
// the bank table already shows them. Stage 1 would then see a bank that was just precharged as
// ready for an ACT, or a read right behind a WR as ready for its RD, and the batch rule would
// give way to a request that cannot issue. We clear the soon bits that a command of the previous
// cycle rules out, with the delay flags of tmc_sched_corr_table for its issue phase, under the
// same rules as tmc_sched_corr.
module tmc_sched_soon
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  tmc_phy_cmd_t [ NUM_SLOTS-1:0] i_prev,
  input  logic         [NUM_PHASES-1:0] i_soon         [NUM_DELAYS],
  input  logic         [ MAX_RANKS-1:0] i_faw_next_soon,
  output logic         [ NUM_BANKS-1:0] o_act,
  output logic         [ NUM_BANKS-1:0] o_rd,
  output logic         [ NUM_BANKS-1:0] o_wr,
  output logic         [ NUM_BANKS-1:0] o_pre
);

  localparam int SLOT_COL = 0;
  localparam int SLOT_ROW = 1;

  // verilator lint_off UNUSEDSIGNAL
  // only the delays that a command of either slot starts are read
  tmc_decoded_t                  col;
  tmc_decoded_t                  row;
  logic         [NUM_DELAYS-1:0] col_soon;
  logic         [NUM_DELAYS-1:0] row_soon;
  // verilator lint_on UNUSEDSIGNAL

  assign col = decode(i_prev[SLOT_COL]);
  assign row = decode(i_prev[SLOT_ROW]);

  // each delay's flag for the phase of each slot, shared by every bank
  always_comb begin
    for (int k = 0; k < NUM_DELAYS; k++) begin
      col_soon[k] = i_soon[k][i_prev[SLOT_COL].phase];
      row_soon[k] = i_soon[k][i_prev[SLOT_ROW].phase];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic col_rank;
      logic col_bg;
      logic col_bank;
      logic row_rank;
      logic row_bg;
      logic row_bank;
      logic row_maint;

      col_rank  = col.rank == RANK_W'(b / BANKS_PER_RANK);
      col_bg    = col_rank && col.bg == BG_W'((b / NUM_BAS) % NUM_BGS_PER_RANK);
      col_bank  = col_bg && col.ba == BA_W'(b % NUM_BAS);
      row_rank  = i_prev[SLOT_ROW].valid && row.rank == RANK_W'(b / BANKS_PER_RANK);
      row_bg    = row_rank && row.bg == BG_W'((b / NUM_BAS) % NUM_BGS_PER_RANK);
      row_bank  = row_bg && row.ba == BA_W'(b % NUM_BAS);
      row_maint = row_rank && !row.act && !row.prepb;

      // RD and WR
      o_rd[b]   = 1'b1;
      o_wr[b]   = 1'b1;
      if (col.rd) begin
        o_rd[b] &= col_rank ? col_soon[DLY_CCD_S] : col_soon[DLY_RR_RANK];
        o_wr[b] &= col_rank ? col_soon[DLY_RTW] : col_soon[DLY_RTW_RANK];
        if (col_bg) begin
          o_rd[b] &= col_soon[DLY_CCD_L];
        end
      end
      if (col.wr) begin
        o_rd[b] &= col_rank ? col_soon[DLY_WTR_S] : col_soon[DLY_WTR_RANK];
        o_wr[b] &= col_rank ? col_soon[DLY_CCD_S] : col_soon[DLY_RR_RANK];
        if (col_bg) begin
          o_rd[b] &= col_soon[DLY_WTR_L];
          o_wr[b] &= col_soon[DLY_CCD_L_WR];
        end
      end
      if (row.act && row_bank) begin
        o_rd[b] &= row_soon[DLY_RCD];
        o_wr[b] &= row_soon[DLY_RCD];
      end
      if (row.mrr && !row_rank) begin
        o_rd[b] &= row_soon[DLY_RR_RANK];
        o_wr[b] &= row_soon[DLY_RTW_RANK];
      end

      // ACT
      o_act[b] = 1'b1;
      if (col.rda && col_bank) begin
        o_act[b] &= col_soon[DLY_RDA_ACT];
      end
      if (col.wra && col_bank) begin
        o_act[b] &= col_soon[DLY_WRA_ACT];
      end
      if (row.act && row_rank) begin
        o_act[b] &= row_soon[DLY_RRD_S] && i_faw_next_soon[b/BANKS_PER_RANK];
        if (row_bg) begin
          o_act[b] &= row_soon[DLY_RRD_L];
        end
        if (row_bank) begin
          o_act[b] &= row_soon[DLY_RC];
        end
      end
      if (row.prepb && row_bank) begin
        o_act[b] &= row_soon[DLY_RP];
      end

      // PRE
      o_pre[b] = 1'b1;
      if (col.rd && col_bank) begin
        o_pre[b] &= col_soon[DLY_RTP];
      end
      if (col.wr && col_bank) begin
        o_pre[b] &= col_soon[DLY_WR_PRE];
      end
      if (row.act && row_bank) begin
        o_pre[b] &= row_soon[DLY_RAS];
      end

      // Only the engine knows what a maintenance command did to its rank.
      if (row_maint) begin
        o_rd[b]  = 1'b0;
        o_wr[b]  = 1'b0;
        o_act[b] = 1'b0;
        o_pre[b] = 1'b0;
      end
    end
  end

endmodule
