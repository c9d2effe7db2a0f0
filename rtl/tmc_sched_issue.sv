// Scheduler stage 3: re-check the two candidates, choose phases and fill the slots
//
// Stage 2 registers two column and two row candidates, each with a one-hot bank select, so
// the timing masks of a candidate's bank come out of a 64-way AND-OR. Those masks lack the
// commands of the previous cycle, which every other unit sees only from the PHY interface's
// register, so we AND in our own correction from a registered copy of that cycle's slots, and
// we count our unseen ACT against the PRAC manager's gates. Both candidates of a slot are
// checked side by side and the first that passes issues. The column slot takes its first legal
// phase, then the row slot (maintenance first, then a row candidate, then an idle precharge)
// takes the first legal phase that does not overlap it on the CA bus. This stage also owns the bank
// table, the forward credits, the write recovery counters, the auto-precharge tRAS timers and the
// idle close.
module tmc_sched_issue
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
  import tmc_timing_pkg::tmc_delay_t;
  import tmc_timing_pkg::tmc_block_t;
  import tmc_timing_pkg::NUM_DELAYS;
(
  input  logic                                              clk,
  input  logic                                              rst_n,
  // only the page policy and the idle timer are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_cfg_t                                          i_cfg,
  // only CWL, tWR, tRTP and tRAS are used here
  input  tmc_timing_t                                       i_tim,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             [     AGE_W-1:0]                 i_now,
  // stage 2 candidates with their banks decoded
  input  tmc_col_cand_t    [  NUM_CAND-1:0]                 i_col,
  input  logic             [  NUM_CAND-1:0][ NUM_BANKS-1:0] i_col_oh,
  input  logic                                              i_col_drop,
  input  tmc_row_cand_t    [  NUM_CAND-1:0]                 i_row,
  input  logic             [  NUM_CAND-1:0][ NUM_BANKS-1:0] i_row_oh,
  output tmc_col_cand_t    [  NUM_CAND-1:0]                 o_col,
  output tmc_row_cand_t    [  NUM_CAND-1:0]                 o_row,
  // timing engine
  input  logic             [ NUM_BANKS-1:0][NUM_PHASES-1:0] i_act_mask,
  input  logic             [ NUM_BANKS-1:0][NUM_PHASES-1:0] i_rd_mask,
  input  logic             [ NUM_BANKS-1:0][NUM_PHASES-1:0] i_wr_mask,
  input  logic             [ NUM_BANKS-1:0][NUM_PHASES-1:0] i_pre_mask,
  input  tmc_rank_mask_t   [ MAX_RANKS-1:0]                 i_rank_mask,
  input  logic             [ MAX_RANKS-1:0][NUM_PHASES-1:0] i_faw_next_mask,
  input  logic             [ MAX_RANKS-1:0]                 i_faw_next_soon,
  input  tmc_delay_t                                        i_delay_next   [NUM_DELAYS],
  input  logic             [ NUM_BANKS-1:0]                 i_act_soon,
  input  logic             [ NUM_BANKS-1:0]                 i_rd_soon,
  input  logic             [ NUM_BANKS-1:0]                 i_wr_soon,
  input  logic             [ NUM_BANKS-1:0]                 i_pre_soon,
  // stage 1 view: the soon bits with the previous cycle's commands applied
  output logic             [ NUM_BANKS-1:0]                 o_miss_ok,
  output logic             [ NUM_BANKS-1:0]                 o_claimed,
  output logic             [ NUM_BANKS-1:0]                 o_rd_soon,
  output logic             [ NUM_BANKS-1:0]                 o_wr_soon,
  // queue checks against the registered candidates
  input  logic             [   NUM_CHK-1:0]                 i_rq_chk_hit,
  input  logic             [   NUM_CHK-1:0]                 i_wq_chk_hit,
  input  logic             [  NUM_CAND-1:0]                 i_aged_hit,
  input  logic             [  NUM_CAND-1:0]                 i_rmw_stale,
  input  logic             [  WQ_DEPTH-1:0]                 i_wq_pending,
  input  logic                                              i_fence,
  // batch limit for the WR candidates already in this stage
  input  logic                                              i_wr_stop,
  // forward credits
  input  logic                                              i_fwd_credit,
  output logic                                              o_credit_ok,
  output logic                                              o_credits_home,
  // maintenance and command gates
  input  tmc_maint_req_t                                    i_maint,
  output logic                                              o_maint_ack,
  input  logic             [ MAX_RANKS-1:0]                 i_rank_pending,
  input  logic                                              i_alert,
  input  logic             [ MAX_RANKS-1:0]                 i_obligation,
  input  tmc_act_gate_t                                     i_gate,
  output logic             [    PORT_W-1:0]                 o_act_port,
  output logic                                              o_act_scrub,
  output logic                                              o_drain_valid,
  output logic             [    RANK_W-1:0]                 o_drain_rank,
  // results
  output tmc_issue_t       [ NUM_SLOTS-1:0]                 o_issue,
  input  logic                                              i_wbuf_rd_hold,
  output logic                                              o_wbuf_rd_valid,
  output logic             [  WQ_IDX_W-1:0]                 o_wbuf_rd_idx,
  output logic                                              o_wbuf_rd_fwd,
  output logic             [ ROB_IDX_W-1:0]                 o_wbuf_rd_slot,
  output tmc_col_done_t                                     o_col_done,
  output logic             [  NUM_CAND-1:0]                 o_block_valid,
  output logic             [  NUM_CAND-1:0]                 o_block_wq,
  output logic             [  NUM_CAND-1:0][  RQ_IDX_W-1:0] o_block_idx,
  output tmc_sched_event_t [ NUM_SLOTS-1:0]                 o_event,
  output logic                                              o_close_valid,
  output logic             [BANK_IDX_W-1:0]                 o_close_bank,
  output logic             [BANK_IDX_W-1:0]                 o_idle_bank,
  output logic             [ NUM_BANKS-1:0]                 o_ahead_rd,
  output logic             [ NUM_BANKS-1:0]                 o_ahead_wr,
  output logic             [ NUM_BANKS-1:0]                 o_bank_open,
  output logic             [ NUM_BANKS-1:0][     ROW_W-1:0] o_bank_row
);

  // candidate registers
  tmc_col_cand_t    [  NUM_CAND-1:0]                col_r;
  tmc_row_cand_t    [  NUM_CAND-1:0]                row_r;
  logic             [  NUM_CAND-1:0][NUM_BANKS-1:0] col_rd_sel_r;
  logic             [  NUM_CAND-1:0][NUM_BANKS-1:0] col_wr_sel_r;
  logic             [  NUM_CAND-1:0][NUM_BANKS-1:0] row_sel_r;

  // bank table, credits, timers
  logic             [ NUM_BANKS-1:0]                open_r;
  logic             [ NUM_BANKS-1:0]                open_nxt;
  logic             [ NUM_BANKS-1:0][    ROW_W-1:0] row_of_r;
  logic             [ FWD_CNT_W-1:0]                credit_r;
  logic             [    IDLE_W-1:0]                idle_due;
  logic             [    IDLE_W-1:0]                idle_due_r      [NUM_BANKS];
  logic             [ NUM_BANKS-1:0]                idle_zero_r;
  logic             [ NUM_BANKS-1:0]                idle_reload;
  logic                                             idle_valid_r;
  logic             [BANK_IDX_W-1:0]                idle_bank_r;
  logic             [ NUM_BANKS-1:0]                idle_sel_r;
  logic                                             close_valid_r;
  logic             [BANK_IDX_W-1:0]                close_bank_r;
  logic             [ NUM_BANKS-1:0]                claim_r;
  logic             [ NUM_BANKS-1:0]                claim_wq_r;
  logic             [ NUM_SLOTS-1:0][NUM_BANKS-1:0] slot_oh;
  logic             [ NUM_SLOTS-1:0][NUM_BANKS-1:0] rank_oh;
  logic             [ NUM_BANKS-1:0]                act_oh;
  logic             [ NUM_BANKS-1:0]                claim_nxt;
  logic             [     AGE_W-1:0]                override_wait_r;
  tmc_sched_event_t [ NUM_SLOTS-1:0]                event_r;
  logic             [     TIM_W+1:0]                recovery_span;
  logic             [     TIM_W-1:0]                recovery_load_r;
  logic             [     TIM_W-1:0]                recovery_due;
  logic             [     TIM_W-1:0]                recovery_due_r  [NUM_BANKS];
  logic             [ NUM_BANKS-1:0]                recovery_done_r;
  logic             [ NUM_BANKS-1:0]                recovery_load;

  // earliest RDA and WRA after each bank's ACT
  localparam int AP_RD = 0;
  localparam int AP_WR = 1;
  localparam int AP_KINDS = 2;
  localparam int AP_DUE_W = TIM_W - PHASE_W + 1;
  logic [TIM_W+1:0] ap_span[AP_KINDS];
  logic [TIM_W-1:0] ap_delay_r[AP_KINDS];
  logic [AP_KINDS-1:0] ap_zero_r;
  logic [AP_KINDS-1:0] ap_one_r;
  logic [AP_KINDS-1:0][PHASE_W-1:0] ap_phase;
  logic [AP_KINDS-1:0] ap_carry;
  logic [AP_KINDS-1:0][AP_DUE_W-1:0] ap_due;
  logic [AP_KINDS-1:0][NUM_BANKS-1:0] ap_done_r;
  logic [AP_KINDS-1:0][NUM_BANKS-1:0] ap_at_r;
  logic [PHASE_W-1:0] ap_phase_r[AP_KINDS][NUM_BANKS];
  logic [AP_DUE_W-1:0] ap_due_r[AP_KINDS][NUM_BANKS];
  logic [AP_KINDS-1:0][NUM_BANKS-1:0][NUM_PHASES-1:0] ap_mask;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_ap_mask;
  logic [NUM_CAND-1:0] col_ap_early;

  logic [MAX_RANKS-1:0] act_gate;
  logic [MAX_RANKS-1:0] pre_gate;
  logic [NUM_BANKS-1:0] bank_gate;
  logic [NUM_PORTS-1:0] port_gate;

  // commands of the previous cycle and the correction they need
  tmc_phy_cmd_t [NUM_SLOTS-1:0] prev_r;
  logic prev_act;
  logic [PORT_W-1:0] act_port_r;
  logic act_scrub_r;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_corr_rd;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_corr_wr;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] row_corr_act;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] row_corr_pre;
  logic [NUM_PHASES-1:0] idle_corr_pre;
  logic [NUM_PHASES-1:0] maint_corr;
  logic [NUM_PHASES-1:0] maint_corr_mrr;
  logic [NUM_PHASES-1:0] maint_corr_sel;

  // maintenance grant hold and late drops
  logic [1:0] maint_hold_r;
  tmc_cmd_e maint_last_cmd_r;
  logic [RANK_W-1:0] maint_last_rank_r;
  logic maint_repeat;
  logic maint_valid;
  logic maint_stale;
  logic [NUM_CAND-1:0][NUM_BANKS-1:0] col_sel;
  logic [NUM_CAND-1:0] col_gated;
  logic [NUM_CAND-1:0] row_act_gated;

  // Column slot, per candidate and then for the one that issues. The first candidate that
  // passes issues, and col_second selects the second.
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_mask;
  logic [NUM_CAND-1:0] col_open;
  logic [NUM_CAND-1:0][ROW_W-1:0] col_bank_row;
  logic [NUM_CAND-1:0] col_live;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_corr;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_phases;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] col_phase_oh;
  logic [NUM_CAND-1:0] col_pass;
  logic [NUM_CAND-1:0] col_cmd_pass;
  logic [NUM_CAND-1:0] col_static;
  logic [NUM_CAND-1:0] col_recovering;
  logic [NUM_CAND-1:0] col_auto_pre;
  logic [NUM_CAND-1:0] col_wbuf;
  tmc_cmd_e [NUM_CAND-1:0] col_kind_cmd;
  logic col_second;
  // only the fields of a command are read from the candidate that issues
  /* verilator lint_off UNUSEDSIGNAL */
  tmc_col_cand_t col_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANK_IDX_W-1:0] col_issued_bank;
  logic col_go;
  logic col_cmd_go;
  logic [NUM_PHASES-1:0] col_phase_sel;
  logic [NUM_PHASES:0] busy;
  logic [NUM_PHASES:0] col_slot;
  tmc_cmd_e col_cmd;

  // Row slot, per candidate and then for the one that issues
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] act_sel_mask;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] pre_sel_mask;
  logic [NUM_PHASES-1:0] idle_mask;
  logic [NUM_CAND-1:0] row_open;
  logic [NUM_CAND-1:0][ROW_W-1:0] row_bank_row;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] row_col_bank;
  logic [NUM_CAND-1:0] row_same_bank;
  logic [NUM_CAND-1:0] row_hit_wait;
  logic [NUM_CAND-1:0] row_need_pre;
  logic [NUM_CAND-1:0] row_need_act;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] row_mask;
  logic [NUM_CAND-1:0][NUM_PHASES-1:0] row_first;
  logic [NUM_CAND-1:0] row_pass;
  logic [NUM_CAND-1:0] row_blocked;
  logic [NUM_CAND-1:0] row_claimed;
  logic [NUM_CAND-1:0] row_protected;
  logic [NUM_CAND-1:0] row_override;
  logic row_ok;
  logic row_go;
  logic row_second;
  /* verilator lint_off UNUSEDSIGNAL */
  tmc_row_cand_t row_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_issued_act;
  logic close_load;
  logic [BANK_IDX_W-1:0] close_load_bank;
  logic idle_blocked;

  logic maint_rank_open;
  logic maint_ready;
  logic maint_pre;
  logic [NUM_PHASES-1:0] maint_mask;
  logic [NUM_PHASES-1:0] maint_first;
  logic maint_go;
  tmc_cmd_e maint_cmd;

  logic idle_go;
  logic [NUM_PHASES-1:0] idle_first;

  tmc_issue_t [NUM_SLOTS-1:0] issue;
  logic [NUM_BANKS-1:0] idle_expired;
  logic [NUM_BANKS-1:0] idle_held;

  // phases free for a command of one or two CK after the column command
  function automatic logic [NUM_PHASES-1:0] fit(logic [NUM_PHASES-1:0] mask,
                                                logic [NUM_PHASES:0] taken, logic two_ck);
    logic [NUM_PHASES-1:0] result;
    for (int p = 0; p < NUM_PHASES; p++) begin
      result[p] = mask[p] && !taken[p] && !(two_ck && taken[p+1]);
    end
    return result;
  endfunction

  // First free phase of a row-slot command for each phase the column command may take, with
  // the last entry for no column command. These are worked out beside the column's own phase
  // choice, which then only selects one of them.
  function automatic logic [NUM_PHASES:0][NUM_PHASES-1:0] first_fits(logic [NUM_PHASES-1:0] mask,
                                                                     logic two_ck);
    logic [NUM_PHASES:0][NUM_PHASES-1:0] result;
    for (int c = 0; c <= NUM_PHASES; c++) begin
      logic [NUM_PHASES:0] taken;
      taken = '0;
      if (c < NUM_PHASES) begin
        taken[c]   = 1'b1;
        taken[c+1] = 1'b1;
      end
      result[c] = first_phase(fit(mask, taken, two_ck));
    end
    return result;
  endfunction

  function automatic logic [NUM_PHASES-1:0] select_fit(logic [NUM_PHASES:0][NUM_PHASES-1:0] fits,
                                                       logic [NUM_PHASES:0] slot);
    logic [NUM_PHASES-1:0] result;
    result = '0;
    for (int c = 0; c <= NUM_PHASES; c++) begin
      result |= slot[c] ? fits[c] : '0;
    end
    return result;
  endfunction

  // candidate registers with the one-hot bank select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_r        <= '0;
      row_r        <= '0;
      col_rd_sel_r <= '0;
      col_wr_sel_r <= '0;
      row_sel_r    <= '0;
    end else begin
      col_r <= i_col;
      row_r <= i_row;
      for (int k = 0; k < NUM_CAND; k++) begin
        col_rd_sel_r[k] <= (i_col[k].valid && i_col[k].kind inside {COL_RD, COL_RMW}) ?
          i_col_oh[k] : '0;
        col_wr_sel_r[k] <= (i_col[k].valid && i_col[k].kind == COL_WR) ? i_col_oh[k] : '0;
      end
      row_sel_r <= i_row_oh;
    end
  end

  assign o_col   = col_r;
  assign o_row   = row_r;
  assign col_sel = col_rd_sel_r | col_wr_sel_r;

  // previous cycle's slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_r      <= '0;
      act_port_r  <= '0;
      act_scrub_r <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        prev_r[s] <= issue[s].cmd;
      end
      if (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT) begin
        act_port_r  <= row_issued.port;
        act_scrub_r <= row_issued.scrub;
      end
    end
  end

  assign prev_act = prev_r[1].valid && prev_r[1].cmd == CMD_ACT;

  tmc_block_t                  corr_block[NUM_DELAYS];
  logic       [NUM_PHASES-1:0] corr_soon [NUM_DELAYS];
  logic       [ NUM_BANKS-1:0] soon_act;
  logic       [ NUM_BANKS-1:0] soon_rd;
  logic       [ NUM_BANKS-1:0] soon_wr;
  logic       [ NUM_BANKS-1:0] soon_pre;

  tmc_sched_corr_table u_corr_table (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_delay(i_delay_next),
    .i_prev (prev_r),
    .o_block(corr_block),
    .o_soon (corr_soon)
  );

  tmc_sched_soon u_soon (
    .i_prev         (prev_r),
    .i_soon         (corr_soon),
    .i_faw_next_soon(i_faw_next_soon),
    .o_act          (soon_act),
    .o_rd           (soon_rd),
    .o_wr           (soon_wr),
    .o_pre          (soon_pre)
  );

  assign o_rd_soon = i_rd_soon & soon_rd;
  assign o_wr_soon = i_wr_soon & soon_wr;

  // verilator lint_off PINCONNECTEMPTY
  // each candidate needs the masks of its own commands only
  for (genvar k = 0; k < NUM_CAND; k++) begin : g_corr
    tmc_sched_corr u_col_corr (
      .i_prev    (prev_r),
      .i_block   (corr_block),
      .i_faw_next(i_faw_next_mask),
      .i_rank    (col_r[k].addr.rank),
      .i_bg      (col_r[k].addr.bg),
      .i_ba      (col_r[k].addr.ba),
      .o_act     (),
      .o_rd      (col_corr_rd[k]),
      .o_wr      (col_corr_wr[k]),
      .o_pre     (),
      .o_maint   (),
      .o_mrr     ()
    );

    tmc_sched_corr u_row_corr (
      .i_prev    (prev_r),
      .i_block   (corr_block),
      .i_faw_next(i_faw_next_mask),
      .i_rank    (row_r[k].addr.rank),
      .i_bg      (row_r[k].addr.bg),
      .i_ba      (row_r[k].addr.ba),
      .o_act     (row_corr_act[k]),
      .o_rd      (),
      .o_wr      (),
      .o_pre     (row_corr_pre[k]),
      .o_maint   (),
      .o_mrr     ()
    );
  end

  tmc_sched_corr u_idle_corr (
    .i_prev    (prev_r),
    .i_block   (corr_block),
    .i_faw_next(i_faw_next_mask),
    .i_rank    (idle_bank_r[BANK_IDX_W-1-:RANK_W]),
    .i_bg      (idle_bank_r[BA_W+:BG_W]),
    .i_ba      (idle_bank_r[BA_W-1:0]),
    .o_act     (),
    .o_rd      (),
    .o_wr      (),
    .o_pre     (idle_corr_pre),
    .o_maint   (),
    .o_mrr     ()
  );

  tmc_sched_corr u_maint_corr (
    .i_prev    (prev_r),
    .i_block   (corr_block),
    .i_faw_next(i_faw_next_mask),
    .i_rank    (i_maint.rank),
    .i_bg      ('0),
    .i_ba      (i_maint.ba),
    .o_act     (),
    .o_rd      (),
    .o_wr      (),
    .o_pre     (),
    .o_maint   (maint_corr),
    .o_mrr     (maint_corr_mrr)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ACT gates, with our own ACT of the previous cycle counted where the gate has not seen it.
  // A rank being drained gets no PREpb either. Every PREpb would hold its PREab back for a
  // cycle, so a run of them could push an RFMab past its deadline.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      act_gate[r] = i_gate.act_block[r] ||
        (prev_act && prev_r[1].rank == RANK_W'(r) && i_gate.act_block_next[r]) ||
        (i_maint.valid && (i_maint.block_act || i_maint.drain) && i_maint.rank == RANK_W'(r));
      pre_gate[r] = i_gate.pre_block[r] ||
        (i_maint.valid && i_maint.drain && i_maint.rank == RANK_W'(r));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_gate[b] = i_gate.bank_act_block[b];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_gate[p] = i_gate.port_act_block[p] ||
        (prev_act && !act_scrub_r && act_port_r == PORT_W'(p) && i_gate.port_act_block_next[p]);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_miss_ok[b] = open_r[b] ?
        (i_pre_soon[b] && soon_pre[b] && !pre_gate[b/BANKS_PER_RANK]) :
        (i_act_soon[b] && soon_act[b] && !act_gate[b/BANKS_PER_RANK] && !bank_gate[b]);
    end
  end

  assign o_drain_valid = i_maint.valid && i_maint.drain;
  assign o_drain_rank  = i_maint.rank;

  // column slot: masks and bank state of each candidate's bank
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      col_mask[k]       = '0;
      col_open[k]       = 1'b0;
      col_bank_row[k]   = '0;
      col_recovering[k] = 1'b0;
      col_ap_mask[k]    = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        col_mask[k] |= (col_rd_sel_r[k][b] ? i_rd_mask[b] : '0) |
          (col_wr_sel_r[k][b] ? i_wr_mask[b] : '0);
        col_open[k] |= col_sel[k][b] && open_r[b];
        col_bank_row[k] |= col_sel[k][b] ? row_of_r[b] : '0;
        col_recovering[k] |= col_rd_sel_r[k][b] && !recovery_done_r[b];
        col_ap_mask[k] |= (col_rd_sel_r[k][b] ? ap_mask[AP_RD][b] : '0) |
          (col_wr_sel_r[k][b] ? ap_mask[AP_WR][b] : '0);
      end
    end
  end

  // Only the first candidate can be a bypassed read, which i_col_drop names.
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      unique case (col_r[k].kind)
        COL_WR:  col_gated[k] = i_gate.wr_block[col_r[k].addr.rank];
        COL_FWD: col_gated[k] = 1'b0;
        default: col_gated[k] = i_gate.rd_block[col_r[k].addr.rank];
      endcase
      col_live[k] = 1'b0;
      if (col_r[k].kind == COL_FWD) begin
        col_live[k] = i_wq_pending[col_r[k].tie] && credit_r != '0 && !i_wbuf_rd_hold;
      end else begin
        col_live[k] = col_open[k] && col_bank_row[k] == col_r[k].addr.row && !col_gated[k] &&
          !(k == 0 && i_col_drop) && !(o_drain_valid && col_r[k].addr.rank == o_drain_rank) &&
          !(col_r[k].kind == COL_RMW && i_rmw_stale[k]) &&
          !(col_r[k].kind == COL_WR && (i_wbuf_rd_hold || i_wr_stop));
      end

      col_corr[k]     = col_r[k].kind == COL_WR ? col_corr_wr[k] : col_corr_rd[k];
      col_phases[k]   = col_r[k].kind == COL_FWD ? '1 : (col_mask[k] & col_corr[k]);
      col_pass[k]     = col_r[k].valid && !i_fence && col_live[k] && |col_phases[k];
      // A column command that fails only for want of a phase has no first phase either, so the
      // CA window of the row slot is formed without waiting for the OR of the phases.
      col_static[k]   = col_r[k].valid && !i_fence && col_live[k] && col_r[k].kind != COL_FWD;
      col_cmd_pass[k] = col_static[k] && |col_phases[k];
      col_phase_oh[k] = first_phase(col_phases[k]);
      // The tRAS mask is a thermometer, so the first phase is in it when every phase is.
      col_ap_early[k] = |(col_phases[k] & ~col_ap_mask[k]);
    end
  end

  // the first candidate that passes issues
  assign col_second = !col_pass[0];
  assign col_go = col_pass[0] || col_pass[1];
  assign col_cmd_go = col_second ? col_cmd_pass[1] : col_cmd_pass[0];
  assign col_issued = col_second ? col_r[1] : col_r[0];
  assign col_issued_bank = bank_index(col_issued.addr);
  assign col_phase_sel = col_second ? col_phase_oh[1] : col_phase_oh[0];

  // The CA window of the row slot. A static first candidate without a phase leaves its bits
  // clear, so only the second candidate's bits wait for the first one's result.
  assign col_slot[NUM_PHASES-1:0] = (col_static[0] ? col_phase_oh[0] : '0) |
    (col_second && col_static[1] ? col_phase_oh[1] : '0);
  assign col_slot[NUM_PHASES] = !col_cmd_go;
  assign busy = {col_slot[NUM_PHASES-1:0], 1'b0} | {1'b0, col_slot[NUM_PHASES-1:0]};

  // page policy for the column command
  // A read inside its bank's write recovery goes out as RD, because the internal precharge of
  // an RDA at T + tRTP would cut tWR of the earlier WR short. An RDA or WRA whose internal
  // precharge would come before ACT + tRAS goes out as RD or WR too, and the idle close shuts
  // the row once its PRE is due.
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      unique case (i_cfg.page_policy)
        PAGE_CLOSED: col_auto_pre[k] = 1'b1;
        PAGE_ADAPTIVE: begin
          col_auto_pre[k] = col_r[k].kind != COL_RMW && !i_rq_chk_hit[k == 0 ? CHK_COL : CHK_COL2]
            && !i_wq_chk_hit[k == 0 ? CHK_COL : CHK_COL2];
        end
        default:     col_auto_pre[k] = 1'b0;
      endcase
      if ((col_r[k].kind != COL_WR && col_recovering[k]) || col_ap_early[k]) begin
        col_auto_pre[k] = 1'b0;
      end
      unique case (col_r[k].kind)
        COL_WR:  col_kind_cmd[k] = col_auto_pre[k] ? CMD_WRA : CMD_WR;
        default: col_kind_cmd[k] = col_auto_pre[k] ? CMD_RDA : CMD_RD;
      endcase
    end
  end

  assign col_cmd = col_second ? col_kind_cmd[1] : col_kind_cmd[0];

  // maintenance request
  always_comb begin
    logic refsb_open;
    maint_rank_open = 1'b0;
    refsb_open      = 1'b0;
    for (int b = 0; b < BANKS_PER_RANK; b++) begin
      maint_rank_open |= open_r[{i_maint.rank, (BANK_IDX_W-RANK_W)'(b)}];
      if (b % (1 << BA_W) == int'(i_maint.ba)) begin
        refsb_open |= open_r[{i_maint.rank, (BANK_IDX_W-RANK_W)'(b)}];
      end
    end

    maint_pre = i_maint.drain && maint_rank_open && i_maint.cmd != CMD_PREAB;
    maint_cmd = maint_pre ? CMD_PREAB : i_maint.cmd;
    unique case (i_maint.cmd)
      CMD_REFAB, CMD_RFMAB, CMD_SRE, CMD_MPC, CMD_MRW: maint_ready = !maint_rank_open;
      CMD_REFSB:                                       maint_ready = !refsb_open;
      default:                                         maint_ready = 1'b1;
    endcase

    unique case (maint_cmd)
      CMD_PREAB: maint_mask = i_rank_mask[i_maint.rank].prea;
      CMD_REFAB: maint_mask = i_rank_mask[i_maint.rank].refab;
      CMD_REFSB: maint_mask = i_rank_mask[i_maint.rank].refsb[i_maint.ba];
      CMD_RFMAB: maint_mask = i_rank_mask[i_maint.rank].rfm;
      CMD_MRW:   maint_mask = i_rank_mask[i_maint.rank].mrw;
      CMD_MRR:   maint_mask = i_rank_mask[i_maint.rank].mrr;
      CMD_MPC:   maint_mask = i_rank_mask[i_maint.rank].mpc;
      CMD_PDE:   maint_mask = i_rank_mask[i_maint.rank].pde;
      CMD_PDX:   maint_mask = i_rank_mask[i_maint.rank].pdx;
      CMD_SRE:   maint_mask = i_rank_mask[i_maint.rank].sre;
      CMD_SRX:   maint_mask = i_rank_mask[i_maint.rank].srx;
      default:   maint_mask = '0;
    endcase
  end

  // The request is registered on its way here, and its source sees our grant a cycle later
  // still, so a granted request stays up for two more cycles. The same command to the same rank
  // is not served again then. Our own PREab in front of a drain is recorded the same way, so a
  // PREab request right behind it waits too.
  // A PDE is dropped when an entry for its rank has come in since the sequencer decided, and
  // a PDE or SRE while an Alert is up or an obligation is open.
  assign maint_stale = (i_maint.cmd == CMD_PDE && (i_rank_pending[i_maint.rank] || |i_obligation))
    || (i_maint.cmd == CMD_SRE && (i_alert || |i_obligation));
  assign maint_repeat = maint_hold_r != '0 && i_maint.rank == maint_last_rank_r &&
    (i_maint.cmd == maint_last_cmd_r || (maint_pre && maint_last_cmd_r == CMD_PREAB));
  assign maint_valid = i_maint.valid && !maint_repeat && !maint_stale;
  assign maint_corr_sel = maint_cmd == CMD_MRR ? maint_corr_mrr : maint_corr;

  // A maintenance command never shares its cycle with a column command to its rank.
  assign maint_first = select_fit(
    first_fits(maint_mask & maint_corr_sel, is_two_ck(maint_cmd)), col_slot
  );
  assign maint_go = rst_n && maint_valid && (maint_pre || maint_ready) && |fit(
    maint_mask & maint_corr_sel, busy, is_two_ck(maint_cmd)
  ) && !(col_cmd_go && col_issued.addr.rank == i_maint.rank);
  assign o_maint_ack = maint_go && !maint_pre;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_hold_r      <= '0;
      maint_last_cmd_r  <= CMD_NOP;
      maint_last_rank_r <= '0;
    end else if (maint_go) begin
      maint_hold_r      <= 2'd2;
      maint_last_cmd_r  <= maint_cmd;
      maint_last_rank_r <= i_maint.rank;
    end else if (maint_hold_r != '0) begin
      maint_hold_r <= maint_hold_r - 2'd1;
    end
  end

  // row candidates: ACT or PRE from the live bank state
  always_comb begin
    idle_mask = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      idle_mask |= idle_sel_r[b] && open_r[b] ? i_pre_mask[b] & idle_corr_pre : '0;
    end
    for (int k = 0; k < NUM_CAND; k++) begin
      act_sel_mask[k] = '0;
      pre_sel_mask[k] = '0;
      row_open[k]     = 1'b0;
      row_claimed[k]  = 1'b0;
      row_bank_row[k] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        row_claimed[k] |= row_sel_r[k][b] && claim_r[b];
        act_sel_mask[k] |= row_sel_r[k][b] ? i_act_mask[b] : '0;
        pre_sel_mask[k] |= row_sel_r[k][b] ? i_pre_mask[b] : '0;
        row_open[k] |= row_sel_r[k][b] && open_r[b];
        row_bank_row[k] |= row_sel_r[k][b] ? row_of_r[b] : '0;
      end
    end
  end

  // A row candidate to the bank of the column command that issues beside it is dropped. The
  // bank compares run on the registered fields, beside the column's own re-check.
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        row_col_bank[k][c] = bank_index(col_r[c].addr) == bank_index(row_r[k].addr);
      end
      row_same_bank[k] = col_second ? col_cmd_pass[1] && row_col_bank[k][1] :
        col_cmd_pass[0] && row_col_bank[k][0];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      row_hit_wait[k] = k == 0 ? i_rq_chk_hit[CHK_ROW] || i_wq_chk_hit[CHK_ROW] :
        i_rq_chk_hit[CHK_ROW2] || i_wq_chk_hit[CHK_ROW2];
      row_act_gated[k] = act_gate[row_r[k].addr.rank] || |(row_sel_r[k] & bank_gate) ||
        (port_gate[row_r[k].port] && !row_r[k].scrub);
      row_need_act[k] = !row_open[k] && !row_act_gated[k];
      // A throttled port neither opens nor closes a row, so it cannot waste another entry's row.
      row_need_pre[k] = row_open[k] && row_bank_row[k] != row_r[k].addr.row &&
        !(i_gate.port_act_block[row_r[k].port] && !row_r[k].scrub);
      // A row is kept open while a queued entry of either queue hits it, or while the entry that
      // opened it has not issued its column command yet (its hit bit is two cycles late). An
      // aged entry may still close it, claimed or not, unless an aged entry hits it too, but
      // only once per sixteenth of the age cap, so a backlog of aged entries cannot close rows
      // back to back. The opener's hit bit is in place by then, because the two stages ahead
      // hold back a bank's entries while its ACT is a candidate here.
      row_protected[k] = row_hit_wait[k] || row_claimed[k];
      row_override[k] = row_r[k].prio == CLASS_AGED && override_wait_r == '0 && !i_aged_hit[k];
      row_blocked[k] = row_need_pre[k] && row_protected[k] && !row_override[k];

      if (row_need_act[k]) begin
        row_mask[k] = act_sel_mask[k] & row_corr_act[k];
      end else if (row_need_pre[k]) begin
        row_mask[k] = pre_sel_mask[k] & row_corr_pre[k];
      end else begin
        row_mask[k] = '0;
      end

      row_first[k] = select_fit(first_fits(row_mask[k], row_need_act[k]), col_slot);
      row_pass[k] = row_r[k].valid && !row_same_bank[k] && !row_blocked[k] &&
        !(row_need_pre[k] && pre_gate[row_r[k].addr.rank]) && |fit(row_mask[k], busy,
                                                                   row_need_act[k]);
    end
  end

  // the first row candidate that passes issues
  assign row_second = !row_pass[0];
  assign row_ok = row_pass[0] || row_pass[1];
  assign row_go = row_ok && !maint_go;
  assign row_issued = row_second ? row_r[1] : row_r[0];
  assign row_issued_act = row_second ? row_need_act[1] : row_need_act[0];

  // idle close when the row slot is free
  assign idle_first = select_fit(first_fits(idle_mask, 1'b0), col_slot);
  assign idle_blocked = i_rq_chk_hit[CHK_IDLE] || i_wq_chk_hit[CHK_IDLE];
  assign idle_go = idle_valid_r && !idle_blocked && !pre_gate[idle_bank_r[BANK_IDX_W-1-:RANK_W]] &&
    !maint_go && !row_go && |fit(
    idle_mask, busy, 1'b0
  ) && !(col_cmd_go && col_issued_bank == idle_bank_r);

  // Slot contents. The fields of an empty slot have no meaning, so only the valid bits wait
  // for the go decisions, which come last in the cycle.
  always_comb begin
    issue              = '0;

    issue[0].cmd.valid = col_cmd_go;
    issue[0].cmd.phase = phase_index(col_phase_sel);
    issue[0].cmd.cmd   = col_cmd;
    issue[0].cmd.rank  = col_issued.addr.rank;
    issue[0].cmd.bg    = col_issued.addr.bg;
    issue[0].cmd.ba    = col_issued.addr.ba;
    issue[0].cmd.col   = {col_issued.addr.col, 4'b0000};
    unique case (col_issued.kind)
      COL_RMW: issue[0].tag = '{kind: RD_RMW, idx: ROB_IDX_W'(col_issued.idx)};
      COL_WR:  issue[0].tag = '{kind: RD_HOST, idx: ROB_IDX_W'(col_issued.idx)};
      default: issue[0].tag = '{kind: col_issued.scrub ? RD_SCRUB : RD_HOST, idx: col_issued.slot};
    endcase

    issue[1].cmd.valid = maint_go || row_go || idle_go;
    if (maint_go) begin
      issue[1].cmd.phase = phase_index(maint_first);
      issue[1].cmd.cmd   = maint_cmd;
      issue[1].cmd.rank  = i_maint.rank;
      if (maint_cmd == CMD_REFSB) begin
        issue[1].cmd.ba = i_maint.ba;
      end
      if (maint_cmd inside {CMD_MRW, CMD_MRR, CMD_MPC}) begin
        issue[1].cmd.mra = i_maint.mra;
        issue[1].cmd.mrd = i_maint.mrd;
      end
      if (maint_cmd == CMD_MRR) begin
        issue[1].tag.kind = RD_MRR;
      end
    end else if (row_ok) begin
      issue[1].cmd.phase = phase_index(row_second ? row_first[1] : row_first[0]);
      issue[1].cmd.cmd   = row_issued_act ? CMD_ACT : CMD_PREPB;
      issue[1].cmd.rank  = row_issued.addr.rank;
      issue[1].cmd.bg    = row_issued.addr.bg;
      issue[1].cmd.ba    = row_issued.addr.ba;
      issue[1].cmd.row   = row_issued_act ? row_issued.addr.row : '0;
    end else begin
      issue[1].cmd.phase                                    = phase_index(idle_first);
      issue[1].cmd.cmd                                      = CMD_PREPB;
      {issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba} = idle_bank_r;
    end
  end

  assign o_issue     = issue;
  assign o_act_port  = act_port_r;
  assign o_act_scrub = act_scrub_r;

  // write buffer read and queue results
  // The write-buffer read needs only the WR masks, so it skips the combined column mask.
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      logic [NUM_PHASES-1:0] wr_mask;
      wr_mask = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr_mask |= col_wr_sel_r[k][b] ? i_wr_mask[b] : '0;
      end
      col_wbuf[k] = col_r[k].valid && !i_fence && col_live[k] && (col_r[k].kind == COL_FWD ||
        (col_r[k].kind == COL_WR && |(wr_mask & col_corr_wr[k])));
    end
  end

  assign o_wbuf_rd_valid = col_second ? col_wbuf[1] : col_wbuf[0];
  assign o_wbuf_rd_idx = col_issued.kind == COL_FWD ? col_issued.tie : col_issued.idx[WQ_IDX_W-1:0];
  assign o_wbuf_rd_fwd = col_issued.kind == COL_FWD;
  assign o_wbuf_rd_slot = col_issued.slot;

  always_comb begin
    o_col_done       = '0;
    o_col_done.valid = col_go;
    o_col_done.wq    = col_issued.wq;
    o_col_done.kind  = col_issued.kind;
    o_col_done.idx   = col_issued.idx;
  end

  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      o_block_valid[k] = row_r[k].valid && row_blocked[k];
      o_block_wq[k]    = row_r[k].wq;
      o_block_idx[k]   = row_r[k].idx;
    end
  end

  // banks of the two issued commands, decoded once
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_oh[s] = issue[s].cmd.valid ?
        NUM_BANKS'(1) << {issue[s].cmd.rank, issue[s].cmd.bg, issue[s].cmd.ba} : '0;
      rank_oh[s] = '0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (issue[s].cmd.valid && issue[s].cmd.rank == RANK_W'(r)) begin
          rank_oh[s][r*BANKS_PER_RANK+:BANKS_PER_RANK] = '1;
        end
      end
    end
  end

  // bank table
  always_comb begin
    open_nxt = open_r;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (issue[s].cmd.cmd == CMD_ACT) begin
        open_nxt = open_nxt | slot_oh[s];
      end else if (issue[s].cmd.cmd inside {CMD_PREPB, CMD_RDA, CMD_WRA}) begin
        open_nxt = open_nxt & ~slot_oh[s];
      end
      if (issue[s].cmd.cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_SRE}) begin
        open_nxt = open_nxt & ~rank_oh[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT) begin
      row_of_r[{issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba}] <= issue[1].cmd.row;
    end
  end

  assign o_bank_open = open_r;
  assign o_bank_row  = row_of_r;

  // A bank opened for a queued entry stays claimed until a column command reaches it.
  assign act_oh      = issue[1].cmd.cmd == CMD_ACT ? slot_oh[1] : '0;
  assign claim_nxt   = open_nxt & (claim_r | act_oh) & ~slot_oh[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_r <= '0;
    end else begin
      claim_r <= claim_nxt;
    end
  end

  // queue that each claimed bank was opened for
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_wq_r <= '0;
    end else if (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT) begin
      claim_wq_r[{issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba}] <= row_issued.wq;
    end
  end

  assign o_claimed  = claim_r;
  assign o_ahead_rd = claim_r & ~claim_wq_r;
  assign o_ahead_wr = claim_r & claim_wq_r;

  // command broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        event_r[s].valid  <= issue[s].cmd.valid;
        event_r[s].cmd    <= issue[s].cmd.cmd;
        event_r[s].rank   <= issue[s].cmd.rank;
        event_r[s].bg     <= issue[s].cmd.bg;
        event_r[s].ba     <= issue[s].cmd.ba;
        event_r[s].row    <= issue[s].cmd.row;
        event_r[s].wr_idx <= issue[s].tag.idx[WQ_IDX_W-1:0];
      end
    end
  end

  assign o_event = event_r;

  // write recovery per bank
  assign recovery_span = (TIM_W+2)'(i_tim.cwl) + (TIM_W+2)'(8) + (TIM_W+2)'(i_tim.t_wr) -
    (TIM_W+2)'(i_tim.t_rtp);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovery_load_r <= '0;
    end else begin
      recovery_load_r <= recovery_span[TIM_W+1] ? '0 : TIM_W'((recovery_span + (TIM_W+2)'(7)) >> 3);
    end
  end

  // Each bank keeps the cycle at which its recovery ends and compares it with the shared
  // counter, which costs less than a down-counter per bank.
  assign recovery_due  = i_now[TIM_W-1:0] + recovery_load_r;

  assign recovery_load = issue[0].cmd.cmd inside {CMD_WR, CMD_WRA} ? slot_oh[0] : '0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_recovery

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        recovery_done_r[b] <= 1'b1;
      end else if (recovery_load[b]) begin
        recovery_done_r[b] <= recovery_load_r == '0;
      end else if (i_now[TIM_W-1:0] == recovery_due_r[b]) begin
        recovery_done_r[b] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (recovery_load[b]) begin
        recovery_due_r[b] <= recovery_due;
      end
    end
  end

  // Auto-precharge after tRAS. Each bank keeps, for RDA and for WRA, whether every phase is
  // past ACT + tRAS less the internal precharge delay, or else the cycle and phase at which that
  // point falls. The cycle of the point less one is compared with the shared counter, so the
  // mask of the point's own cycle comes from registers.
  assign ap_span[AP_RD] = (TIM_W + 2)'(i_tim.t_ras) - (TIM_W + 2)'(i_tim.t_rtp);
  assign ap_span[AP_WR] = (TIM_W+2)'(i_tim.t_ras) - (TIM_W+2)'(i_tim.cwl) - (TIM_W+2)'(8) -
    (TIM_W+2)'(i_tim.t_wr);

  for (genvar a = 0; a < AP_KINDS; a++) begin : g_ap_kind
    logic [TIM_W-1:0] delay;

    assign delay = ap_span[a][TIM_W+1] ? '0 : ap_span[a][TIM_W-1:0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ap_delay_r[a] <= '0;
        ap_zero_r[a]  <= 1'b1;
        ap_one_r[a]   <= 1'b0;
      end else begin
        ap_delay_r[a] <= delay;
        ap_zero_r[a]  <= delay[TIM_W-1:PHASE_W] == '0;
        ap_one_r[a]   <= delay[TIM_W-1:PHASE_W] == (TIM_W - PHASE_W)'(1);
      end
    end

    // point of an ACT in this cycle: cycle offset, phase and the compare value
    assign {ap_carry[a], ap_phase[a]} = {1'b0, issue[1].cmd.phase} +
      {1'b0, ap_delay_r[a][PHASE_W-1:0]};
    assign ap_due[a] = i_now[AP_DUE_W-1:0] + AP_DUE_W'(ap_delay_r[a][TIM_W-1:PHASE_W]) +
      AP_DUE_W'(ap_carry[a]) - AP_DUE_W'(1);

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ap_done_r[a][b] <= 1'b1;
          ap_at_r[a][b]   <= 1'b0;
        end else if (act_oh[b]) begin
          ap_done_r[a][b] <= ap_zero_r[a] && !ap_carry[a];
          ap_at_r[a][b]   <= (ap_zero_r[a] && ap_carry[a]) || (ap_one_r[a] && !ap_carry[a]);
        end else begin
          ap_done_r[a][b] <= ap_done_r[a][b] || ap_at_r[a][b];
          ap_at_r[a][b]   <= i_now[AP_DUE_W-1:0] == ap_due_r[a][b];
        end
      end

      always_ff @(posedge clk) begin
        if (act_oh[b]) begin
          ap_phase_r[a][b] <= ap_phase[a];
          ap_due_r[a][b]   <= ap_due[a];
        end
      end

      assign ap_mask[a][b] = ap_done_r[a][b] ? '1 :
        ap_at_r[a][b] ? NUM_PHASES'('1) << ap_phase_r[a][b] : '0;
    end
  end

  // forward credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_r <= FWD_CNT_W'(FWD_DEPTH);
    end else begin
      credit_r <= credit_r + FWD_CNT_W'(i_fwd_credit) -
        FWD_CNT_W'(col_go && col_issued.kind == COL_FWD);
    end
  end

  assign o_credit_ok    = credit_r != '0;
  assign o_credits_home = credit_r == FWD_CNT_W'(FWD_DEPTH);

  // Past the age cap a PRE may close a row that hits still wait for. Column commands to that
  // row stop from here, so tRTP or tWR runs out and the PRE can issue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid_r <= 1'b0;
      close_bank_r  <= '0;
    end else if (close_valid_r) begin
      if (!open_r[close_bank_r] || i_fence) begin
        close_valid_r <= 1'b0;
      end
    end else if (close_load) begin
      close_valid_r <= 1'b1;
      close_bank_r  <= close_load_bank;
    end
  end

  // an aged row candidate that did not issue its PRE, the first one before the second
  always_comb begin
    close_load      = 1'b0;
    close_load_bank = '0;
    for (int k = NUM_CAND - 1; k >= 0; k--) begin
      if (row_r[k].valid && row_override[k] && row_need_pre[k] &&
          !(row_go && row_second == (k == 1))) begin
        close_load      = 1'b1;
        close_load_bank = bank_index(row_r[k].addr);
      end
    end
  end

  assign o_close_valid = close_valid_r;
  assign o_close_bank  = close_bank_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      override_wait_r <= '0;
    end else if (row_go && !row_issued_act && (row_second ? row_protected[1] : row_protected[0]))
        begin
      override_wait_r <= i_cfg.age_cap >> 4;
    end else if (override_wait_r != '0) begin
      override_wait_r <= override_wait_r - 1'b1;
    end
  end

  // Idle close. Under the open policy a bank is closed once its idle timer has run out. Under
  // the closed and adaptive policies an open bank without a claim is one whose column command
  // went out without auto-precharge, so its timer is zero from that command on. A bank that
  // queued entries still hit is not closed, and its timer starts again so the next bank gets
  // its turn. The pick waits for the bank's PRE to be due, and it passes over the bank picked
  // now when that bank's PRE is legal, so a run of closes takes one cycle each.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      idle_held[b] = idle_sel_r[b] && idle_blocked;
      idle_expired[b] = open_r[b] && !claim_r[b] && idle_zero_r[b] && i_pre_soon[b] &&
        !pre_gate[b/BANKS_PER_RANK] && !(idle_sel_r[b] && |idle_mask);
    end
  end

  assign o_idle_bank = idle_bank_r;

  // The idle timers keep the cycle at which they run out, like the recovery timers.
  assign idle_due    = i_now + i_cfg.idle_timer;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      idle_reload[b] = (issue[0].cmd.valid && col_issued_bank == BANK_IDX_W'(b)) ||
        (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT &&
         {issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba} == BANK_IDX_W'(b)) ||
        (idle_valid_r && idle_blocked && idle_bank_r == BANK_IDX_W'(b));
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_idle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle_zero_r[b] <= 1'b1;
      end else if (idle_reload[b]) begin
        idle_zero_r[b] <= i_cfg.idle_timer == '0 ||
          (i_cfg.page_policy != PAGE_OPEN && !idle_held[b]);
      end else if (i_now == idle_due_r[b]) begin
        idle_zero_r[b] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (idle_reload[b]) begin
        idle_due_r[b] <= idle_due;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_valid_r <= 1'b0;
      idle_bank_r  <= '0;
      idle_sel_r   <= '0;
    end else begin
      idle_valid_r <= 1'b0;
      idle_sel_r   <= '0;
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (idle_expired[b]) begin
          idle_valid_r  <= 1'b1;
          idle_bank_r   <= BANK_IDX_W'(b);
          idle_sel_r    <= '0;
          idle_sel_r[b] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_r <= FWD_CNT_W'(FWD_DEPTH))
  else $error("forward credits above the buffer depth");

  a_credit_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_go && col_issued.kind == COL_FWD |-> credit_r != '0)
  else $error("forward without a credit");

  a_slot_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) (!issue[0].cmd.valid || is_column(
    issue[0].cmd.cmd
  )) && (!issue[1].cmd.valid || !is_column(
    issue[1].cmd.cmd
  )))
  else $error("command in the wrong slot");

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[0].cmd.valid && issue[1].cmd.valid |->
      issue[1].cmd.phase != issue[0].cmd.phase &&
      {1'b0, issue[1].cmd.phase} != {1'b0, issue[0].cmd.phase} + 4'd1 &&
      !(is_two_ck(
    issue[1].cmd.cmd
  ) && {1'b0, issue[1].cmd.phase} + 4'd1 == {1'b0, issue[0].cmd.phase}))
  else $error("the two slots overlap on the CA bus");

  a_no_fence_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_fence |-> !issue[0].cmd.valid && !o_wbuf_rd_valid)
  else $error("column command after the fence");

  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT |->
      !open_r[{
    issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba
  }])
  else $error("ACT to an open bank");

  a_auto_pre_ras :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_RDA, CMD_WRA} |->
      ap_mask[issue[0].cmd.cmd == CMD_WRA][{
    issue[0].cmd.rank, issue[0].cmd.bg, issue[0].cmd.ba
  }][issue[0].cmd.phase])
  else $error("auto-precharge before tRAS of its bank");

  a_rda_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[0].cmd.valid && issue[0].cmd.cmd == CMD_RDA |->
      recovery_done_r[{
    issue[0].cmd.rank, issue[0].cmd.bg, issue[0].cmd.ba
  }])
  else $error("RDA inside the write recovery of its bank");

  a_act_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT |-> !act_gate[issue[1].cmd.rank] &&
      !bank_gate[{
    issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba
  }] && !(port_gate[row_issued.port] && !row_issued.scrub))
  else $error("ACT through a closed gate");

  a_second_col :
  assert property (@(posedge clk) disable iff (!rst_n) col_pass[1] |-> col_r[0].valid)
  else $error("a second column candidate without a first");

  a_row_col_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[0].cmd.valid && issue[1].cmd.valid && issue[1].cmd.cmd inside {CMD_ACT, CMD_PREPB} |->
      {issue[0].cmd.rank, issue[0].cmd.bg, issue[0].cmd.ba} !=
      {issue[1].cmd.rank, issue[1].cmd.bg, issue[1].cmd.ba})
  else $error("a row and a column command to one bank in one cycle");

  a_pre_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[1].cmd.valid && issue[1].cmd.cmd == CMD_PREPB |-> !pre_gate[issue[1].cmd.rank])
  else $error("PREpb to a rank that is being drained");

  a_col_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue[0].cmd.valid |-> !(issue[0].cmd.cmd inside {CMD_RD, CMD_RDA} &&
      i_gate.rd_block[issue[0].cmd.rank]) && !(issue[0].cmd.cmd inside {CMD_WR, CMD_WRA} &&
      i_gate.wr_block[issue[0].cmd.rank]))
  else $error("column command through a closed gate");
`endif

endmodule
