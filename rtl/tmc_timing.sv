// DDR5 timing engine: per-bank, bank-group, rank and bus timers as phase masks
//
// Every constraint is a timer holding the CK left to its earliest legal CK, reloaded from
// per-phase tables by the commands of this cycle. The legal phases of each command next cycle
// are the registered AND of its timers, and a sleeping rank accepts only its exit command.
module tmc_timing
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                                            clk,
  input  logic                                            rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // only the rank and bank counts matter here
  input  tmc_cfg_t                                        i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  input  tmc_timing_t                                     i_tim,
  // commands issued this cycle
  input  tmc_issue_t     [ NUM_SLOTS-1:0]                 i_issue,
  // legal phases in the coming cycle
  output logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] o_act_mask,
  output logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] o_rd_mask,
  output logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] o_wr_mask,
  output logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] o_pre_mask,
  output tmc_rank_mask_t [ MAX_RANKS-1:0]                 o_rank_mask,
  output logic           [NUM_PHASES-1:0]                 o_ca_mask,
  // legal within the next two cycles
  output logic           [ NUM_BANKS-1:0]                 o_act_soon,
  output logic           [ NUM_BANKS-1:0]                 o_rd_soon,
  output logic           [ NUM_BANKS-1:0]                 o_wr_soon,
  output logic           [ NUM_BANKS-1:0]                 o_pre_soon,
  // alert quiet time over
  output logic           [ MAX_RANKS-1:0]                 o_quiet,
  // every timer has run out
  output logic                                            o_settled
);

  localparam int NUM_RANK_BGS = MAX_RANKS * NUM_BGS_PER_RANK;
  localparam int NUM_RANK_BAS = MAX_RANKS * NUM_BAS;
  localparam int FAW_ACTS = 4;
  localparam int SLOT_COL = 0;
  localparam int SLOT_ROW = 1;

  typedef tmc_reload_pick_t [NUM_SLOTS-1:0] slot_reload_t;

  tmc_reload_t                                                     reload;
  tmc_reload_legal_t                                               reload_legal;
  tmc_decoded_t      [   NUM_SLOTS-1:0]                            slot;
  logic              [   NUM_SLOTS-1:0][NUM_DELAYS-1:0][CNT_W-1:0] slot_value;
  tmc_legal_t        [   NUM_SLOTS-1:0][NUM_DELAYS-1:0]            slot_legal;

  // reloads per timer and slot
  slot_reload_t      [   NUM_BANKS-1:0]                            bank_act_load;
  slot_reload_t      [   NUM_BANKS-1:0]                            bank_col_load;
  slot_reload_t      [   NUM_BANKS-1:0]                            bank_pre_load;
  slot_reload_t      [NUM_RANK_BGS-1:0]                            bg_act_load;
  slot_reload_t      [NUM_RANK_BGS-1:0]                            bg_rd_load;
  slot_reload_t      [NUM_RANK_BGS-1:0]                            bg_wr_load;
  slot_reload_t      [NUM_RANK_BAS-1:0]                            ba_idle_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_act_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_rd_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_wr_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_any_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_mode_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_idle_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_refsb_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_preall_load;
  slot_reload_t      [   MAX_RANKS-1:0]                            rank_quiet_load;

  // legal phases of each timer for the coming cycle
  tmc_legal_t        [   NUM_BANKS-1:0]                            bank_act_legal;
  tmc_legal_t        [   NUM_BANKS-1:0]                            bank_col_legal;
  tmc_legal_t        [   NUM_BANKS-1:0]                            bank_pre_legal;
  tmc_legal_t        [NUM_RANK_BGS-1:0]                            bg_act_legal;
  tmc_legal_t        [NUM_RANK_BGS-1:0]                            bg_rd_legal;
  tmc_legal_t        [NUM_RANK_BGS-1:0]                            bg_wr_legal;
  tmc_legal_t        [NUM_RANK_BAS-1:0]                            ba_idle_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_act_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_rd_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_wr_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_any_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_mode_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_idle_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_refsb_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_preall_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            rank_quiet_legal;
  tmc_legal_t        [   MAX_RANKS-1:0]                            faw_legal;
  tmc_legal_t                                                      ca_legal;

  // tFAW: earliest next ACT allowed by each of the last four ACTs, newest first
  logic              [   MAX_RANKS-1:0][  FAW_ACTS-1:0][CNT_W-1:0] faw_r;
  logic              [   MAX_RANKS-1:0][  FAW_ACTS-1:0][CNT_W-1:0] faw_nxt;

  logic              [   MAX_RANKS-1:0]                            rank_on;
  logic              [   NUM_BANKS-1:0]                            bank_on;
  logic              [   NUM_BANKS-1:0][NUM_PHASES-1:0]            act_mask_nxt;
  logic              [   NUM_BANKS-1:0][NUM_PHASES-1:0]            rd_mask_nxt;
  logic              [   NUM_BANKS-1:0][NUM_PHASES-1:0]            wr_mask_nxt;
  logic              [   NUM_BANKS-1:0][NUM_PHASES-1:0]            pre_mask_nxt;
  logic              [   NUM_BANKS-1:0]                            act_soon_nxt;
  logic              [   NUM_BANKS-1:0]                            rd_soon_nxt;
  logic              [   NUM_BANKS-1:0]                            wr_soon_nxt;
  logic              [   NUM_BANKS-1:0]                            pre_soon_nxt;
  tmc_rank_mask_t    [   MAX_RANKS-1:0]                            rank_mask_nxt;
  logic              [   MAX_RANKS-1:0]                            quiet_nxt;

  tmc_timing_table u_table (
    .clk           (clk),
    .i_tim         (i_tim),
    .o_reload      (reload),
    .o_reload_legal(reload_legal)
  );

  // decode and phase select
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot[s] = decode(i_issue[s].cmd);
      for (int k = 0; k < NUM_DELAYS; k++) begin
        slot_value[s][k] = reload[k][i_issue[s].cmd.phase];
        slot_legal[s][k] = reload_legal[k][i_issue[s].cmd.phase];
      end
    end
  end

  function automatic tmc_reload_pick_t col_reload(logic cond, tmc_delay_e delay);
    tmc_reload_pick_t pick;
    pick.load  = cond;
    pick.value = cond ? slot_value[SLOT_COL][delay] : '0;
    pick.legal = cond ? slot_legal[SLOT_COL][delay] : '0;
    return pick;
  endfunction

  function automatic tmc_reload_pick_t row_reload(logic cond, tmc_delay_e delay);
    tmc_reload_pick_t pick;
    pick.load  = cond;
    pick.value = cond ? slot_value[SLOT_ROW][delay] : '0;
    pick.legal = cond ? slot_legal[SLOT_ROW][delay] : '0;
    return pick;
  endfunction

  function automatic tmc_reload_pick_t gate(tmc_reload_pick_t pick, logic enable);
    tmc_reload_pick_t gated;
    gated      = pick;
    gated.load = pick.load && enable;
    return gated;
  endfunction

  // Slot 0 carries only column commands and slot 1 only row and maintenance commands, so each
  // reload is decoded from the one slot that can hold its command. A slot holds one command, so
  // its reload value for a kind of timer is the same for every timer of that kind. We pick it
  // once per slot and give each timer only a load enable for its address.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // each slot reloads only from the commands it may carry
    tmc_decoded_t     col;
    tmc_decoded_t     row;
    // verilator lint_on UNUSEDSIGNAL
    tmc_reload_pick_t col_act;
    tmc_reload_pick_t col_pre;
    tmc_reload_pick_t col_bg_rd;
    tmc_reload_pick_t col_bg_wr;
    tmc_reload_pick_t col_rd_same;
    tmc_reload_pick_t col_rd_other;
    tmc_reload_pick_t col_wr_same;
    tmc_reload_pick_t col_wr_other;
    tmc_reload_pick_t col_quiet;
    tmc_reload_pick_t row_act;
    tmc_reload_pick_t row_col;
    tmc_reload_pick_t row_pre;
    tmc_reload_pick_t row_bg_act;
    tmc_reload_pick_t row_rank_act;
    tmc_reload_pick_t row_rd_same;
    tmc_reload_pick_t row_rd_other;
    tmc_reload_pick_t row_wr_same;
    tmc_reload_pick_t row_wr_other;
    tmc_reload_pick_t row_any;
    tmc_reload_pick_t row_mode;
    tmc_reload_pick_t row_refsb;
    tmc_reload_pick_t row_quiet;
    logic             row_opens_bank;

    col = slot[SLOT_COL];
    row = slot[SLOT_ROW];

    // column slot
    col_act = col_reload(col.rda, DLY_RDA_ACT) | col_reload(col.wra, DLY_WRA_ACT);
    col_pre = col_reload(col.rd, DLY_RTP) | col_reload(col.wr, DLY_WR_PRE);
    col_bg_rd = col_reload(col.rd, DLY_CCD_L) | col_reload(col.wr, DLY_WTR_L);
    col_bg_wr = col_reload(col.wr, DLY_CCD_L_WR);
    col_rd_same = col_reload(col.rd, DLY_CCD_S) | col_reload(col.wr, DLY_WTR_S);
    col_rd_other = col_reload(col.rd, DLY_RR_RANK) | col_reload(col.wr, DLY_WTR_RANK);
    col_wr_same = col_reload(col.wr, DLY_CCD_S) | col_reload(col.rd, DLY_RTW);
    col_wr_other = col_reload(col.wr, DLY_RR_RANK) | col_reload(col.rd, DLY_RTW_RANK);
    col_quiet = col_reload(col.rda, DLY_QUIET_RDA) | col_reload(col.wra, DLY_QUIET_WRA);

    // row slot
    row_act = row_reload(row.act, DLY_RC) | row_reload(row.prepb || row.preab, DLY_RP) |
      row_reload(row.refsb, DLY_RFCSB);
    row_col = row_reload(row.act, DLY_RCD);
    row_pre = row_reload(row.act, DLY_RAS);
    row_bg_act = row_reload(row.act, DLY_RRD_L);
    row_rank_act = row_reload(row.act, DLY_RRD_S) | row_reload(row.refsb, DLY_REFSBRD);
    row_rd_same = row_reload(row.mrr, DLY_CCD_S);
    row_rd_other = row_reload(row.mrr, DLY_RR_RANK);
    row_wr_same = row_reload(row.mrr, DLY_RTW);
    row_wr_other = row_reload(row.mrr, DLY_RTW_RANK);
    row_any = row_reload(row.mrw, DLY_MRW) | row_reload(row.mrr, DLY_MRR) | row_reload(
      row.pdx, DLY_XP) | row_reload(row.srx, DLY_XS) | row_reload(row.pde || row.sre, DLY_CPDED) |
      row_reload(row.refab, DLY_RFC) | row_reload(row.rfm, DLY_RFM);
    row_mode = row_reload(row.mrw || row.mpc, DLY_MRD);
    row_refsb = row_reload(row.refsb, DLY_REFSBRD);
    row_quiet = row_reload(row.act || row.prepb || row.preab, DLY_QUIET);
    row_opens_bank = row.act || row.prepb;

    // per bank
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic col_bank;
      logic row_bank;
      logic row_rank;
      logic row_ba;
      col_bank = {col.rank, col.bg, col.ba} == BANK_IDX_W'(b);
      row_bank = {row.rank, row.bg, row.ba} == BANK_IDX_W'(b);
      row_rank = row.rank == RANK_W'(b >> (BG_W + BA_W));
      row_ba = row_rank && row.ba == BA_W'(b);

      bank_act_load[b][SLOT_COL] = gate(col_act, col_bank);
      bank_act_load[b][SLOT_ROW] = gate(
        row_act, (row_opens_bank && row_bank) || (row.preab && row_rank) || (row.refsb && row_ba));
      bank_col_load[b][SLOT_COL] = '0;
      bank_col_load[b][SLOT_ROW] = gate(row_col, row_bank);
      bank_pre_load[b][SLOT_COL] = gate(col_pre, col_bank);
      bank_pre_load[b][SLOT_ROW] = gate(row_pre, row_bank);
    end

    // per bank group
    for (int g = 0; g < NUM_RANK_BGS; g++) begin
      logic col_bg;
      logic row_bg;
      col_bg                   = {col.rank, col.bg} == (RANK_W + BG_W)'(g);
      row_bg                   = {row.rank, row.bg} == (RANK_W + BG_W)'(g);

      bg_act_load[g][SLOT_COL] = '0;
      bg_act_load[g][SLOT_ROW] = gate(row_bg_act, row_bg);
      bg_rd_load[g][SLOT_COL]  = gate(col_bg_rd, col_bg);
      bg_rd_load[g][SLOT_ROW]  = '0;
      bg_wr_load[g][SLOT_COL]  = gate(col_bg_wr, col_bg);
      bg_wr_load[g][SLOT_ROW]  = '0;
    end

    // per bank address across the bank groups of a rank, for REFsb
    for (int i = 0; i < NUM_RANK_BAS; i++) begin
      logic col_set;
      logic row_set;
      logic row_rank;
      col_set = {col.rank, col.ba} == (RANK_W + BA_W)'(i);
      row_set = {row.rank, row.ba} == (RANK_W + BA_W)'(i);
      row_rank = row.rank == RANK_W'(i >> BA_W);

      ba_idle_load[i][SLOT_COL] = gate(col_act, col_set);
      ba_idle_load[i][SLOT_ROW] =
        gate(row_act, ((row_opens_bank || row.refsb) && row_set) || (row.preab && row_rank));
    end

    // per rank
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic col_same;
      logic row_same;
      col_same                      = col.rank == RANK_W'(r);
      row_same                      = row.rank == RANK_W'(r);

      rank_act_load[r][SLOT_COL]    = '0;
      rank_act_load[r][SLOT_ROW]    = gate(row_rank_act, row_same);

      // column and data bus, with rank switch and turnaround
      rank_rd_load[r][SLOT_COL]     = col_same ? col_rd_same : col_rd_other;
      rank_rd_load[r][SLOT_ROW]     = row_same ? row_rd_same : row_rd_other;
      rank_wr_load[r][SLOT_COL]     = col_same ? col_wr_same : col_wr_other;
      rank_wr_load[r][SLOT_ROW]     = row_same ? row_wr_same : row_wr_other;

      // maintenance and power
      rank_any_load[r][SLOT_COL]    = '0;
      rank_any_load[r][SLOT_ROW]    = gate(row_any, row_same);
      rank_mode_load[r][SLOT_COL]   = '0;
      rank_mode_load[r][SLOT_ROW]   = gate(row_mode, row_same);

      // every bank of the rank, for the all-bank commands
      rank_idle_load[r][SLOT_COL]   = gate(col_act, col_same);
      rank_idle_load[r][SLOT_ROW]   = gate(row_act, row_same);
      rank_refsb_load[r][SLOT_COL]  = '0;
      rank_refsb_load[r][SLOT_ROW]  = gate(row_refsb, row_same);
      rank_preall_load[r][SLOT_COL] = gate(col_pre, col_same);
      rank_preall_load[r][SLOT_ROW] = gate(row_pre, row_same);

      // alert quiet time, from every row open and close
      rank_quiet_load[r][SLOT_COL]  = gate(col_quiet, col_same);
      rank_quiet_load[r][SLOT_ROW]  = gate(row_quiet, row_same);
    end
  end

  // timers
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    tmc_timing_timer u_act (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (bank_act_load[b]),
      .o_legal_nxt(bank_act_legal[b])
    );
    tmc_timing_timer u_col (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (bank_col_load[b]),
      .o_legal_nxt(bank_col_legal[b])
    );
    tmc_timing_timer u_pre (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (bank_pre_load[b]),
      .o_legal_nxt(bank_pre_legal[b])
    );
  end

  for (genvar g = 0; g < NUM_RANK_BGS; g++) begin : g_bg
    tmc_timing_timer u_act (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (bg_act_load[g]),
      .o_legal_nxt(bg_act_legal[g])
    );
    tmc_timing_timer u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (bg_rd_load[g]),
      .o_legal_nxt(bg_rd_legal[g])
    );
    tmc_timing_timer u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (bg_wr_load[g]),
      .o_legal_nxt(bg_wr_legal[g])
    );
  end

  for (genvar i = 0; i < NUM_RANK_BAS; i++) begin : g_ba
    tmc_timing_timer u_idle (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (ba_idle_load[i]),
      .o_legal_nxt(ba_idle_legal[i])
    );
  end

  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank
    tmc_timing_timer u_act (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_act_load[r]),
      .o_legal_nxt(rank_act_legal[r])
    );
    tmc_timing_timer u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_rd_load[r]),
      .o_legal_nxt(rank_rd_legal[r])
    );
    tmc_timing_timer u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_wr_load[r]),
      .o_legal_nxt(rank_wr_legal[r])
    );
    tmc_timing_timer u_any (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_any_load[r]),
      .o_legal_nxt(rank_any_legal[r])
    );
    tmc_timing_timer u_mode (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_mode_load[r]),
      .o_legal_nxt(rank_mode_legal[r])
    );
    tmc_timing_timer u_idle (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_idle_load[r]),
      .o_legal_nxt(rank_idle_legal[r])
    );
    tmc_timing_timer u_refsb (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_refsb_load[r]),
      .o_legal_nxt(rank_refsb_legal[r])
    );
    tmc_timing_timer u_preall (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_preall_load[r]),
      .o_legal_nxt(rank_preall_legal[r])
    );
    tmc_timing_timer u_quiet (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_quiet_load[r]),
      .o_legal_nxt(rank_quiet_legal[r])
    );
  end

  // tFAW window: a new ACT pushes the list, and the fourth newest gates the next ACT
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic act_here;
      act_here = slot[SLOT_ROW].act && slot[SLOT_ROW].rank == RANK_W'(r);
      for (int i = 0; i < FAW_ACTS; i++) begin
        faw_nxt[r][i] = count_after_cycle(faw_r[r][i]);
      end
      if (act_here) begin
        faw_nxt[r][0] = slot_value[SLOT_ROW][DLY_FAW];
        for (int i = 1; i < FAW_ACTS; i++) begin
          faw_nxt[r][i] = count_after_cycle(faw_r[r][i-1]);
        end
      end
      faw_legal[r] = act_here ? legal_of(count_after_cycle(faw_r[r][FAW_ACTS-2])) :
        legal_of(count_after_cycle(faw_r[r][FAW_ACTS-1]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      faw_r <= '0;
    end else begin
      faw_r <= faw_nxt;
    end
  end

  // power-down entry after RD, MRR and WR
  slot_reload_t [MAX_RANKS-1:0] rank_pden_load;
  tmc_legal_t   [MAX_RANKS-1:0] rank_pden_legal;

  always_comb begin
    tmc_reload_pick_t col_pden;
    tmc_reload_pick_t row_pden;
    col_pden = col_reload(slot[SLOT_COL].rd, DLY_RDPDEN) |
      col_reload(slot[SLOT_COL].wr, DLY_WRPDEN);
    row_pden = row_reload(slot[SLOT_ROW].mrr, DLY_RDPDEN);
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_pden_load[r][SLOT_COL] = gate(col_pden, slot[SLOT_COL].rank == RANK_W'(r));
      rank_pden_load[r][SLOT_ROW] = gate(row_pden, slot[SLOT_ROW].rank == RANK_W'(r));
    end
  end

  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_pden
    tmc_timing_timer u_pden (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_reload   (rank_pden_load[r]),
      .o_legal_nxt(rank_pden_legal[r])
    );
  end

  // power state of each rank after this cycle
  logic [MAX_RANKS-1:0] down_r;
  logic [MAX_RANKS-1:0] down_nxt;
  logic [MAX_RANKS-1:0] self_r;
  logic [MAX_RANKS-1:0] self_nxt;
  logic [MAX_RANKS-1:0] awake_nxt;

  always_comb begin
    down_nxt = down_r;
    self_nxt = self_r;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (slot[SLOT_ROW].rank == RANK_W'(r)) begin
        if (slot[SLOT_ROW].pde) begin
          down_nxt[r] = 1'b1;
        end
        if (slot[SLOT_ROW].pdx) begin
          down_nxt[r] = 1'b0;
        end
        if (slot[SLOT_ROW].sre) begin
          self_nxt[r] = 1'b1;
        end
        if (slot[SLOT_ROW].srx) begin
          self_nxt[r] = 1'b0;
        end
      end
    end
    awake_nxt = ~down_nxt & ~self_nxt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_r <= '0;
      self_r <= '0;
    end else begin
      down_r <= down_nxt;
      self_r <= self_nxt;
    end
  end

  // every count at zero once this cycle's reloads are in
  logic settled_nxt;

  always_comb begin
    settled_nxt = ca_legal.mask[0];
    for (int b = 0; b < NUM_BANKS; b++) begin
      settled_nxt &= bank_act_legal[b].mask[0] & bank_col_legal[b].mask[0]
                   & bank_pre_legal[b].mask[0];
    end
    for (int g = 0; g < NUM_RANK_BGS; g++) begin
      settled_nxt &= bg_act_legal[g].mask[0] & bg_rd_legal[g].mask[0] & bg_wr_legal[g].mask[0];
    end
    for (int i = 0; i < NUM_RANK_BAS; i++) begin
      settled_nxt &= ba_idle_legal[i].mask[0];
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      settled_nxt &= rank_act_legal[r].mask[0] & rank_rd_legal[r].mask[0]
                   & rank_wr_legal[r].mask[0] & rank_any_legal[r].mask[0]
                   & rank_mode_legal[r].mask[0] & rank_idle_legal[r].mask[0]
                   & rank_refsb_legal[r].mask[0] & rank_preall_legal[r].mask[0]
                   & rank_quiet_legal[r].mask[0] & rank_pden_legal[r].mask[0];
      for (int i = 0; i < FAW_ACTS; i++) begin
        settled_nxt &= faw_nxt[r][i] == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_settled <= 1'b0;
    end else begin
      o_settled <= settled_nxt;
    end
  end

  // CA bus: a two-CK command at phase 7 holds phase 0 of the next cycle
  always_comb begin
    ca_legal = LEGAL_ALL;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_issue[s].cmd.valid && is_two_ck(
          i_issue[s].cmd.cmd
        ) && i_issue[s].cmd.phase == PHASE_W'(NUM_PHASES - 1)) begin
        ca_legal.mask[0] = 1'b0;
      end
    end
  end

  // present ranks and banks
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_on[r] = (r == 0) || i_cfg.two_ranks;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_on[b] = rank_on[b>>(BG_W+BA_W)] && (i_cfg.banks32 || !b[BA_W-1]);
    end
  end

  // fold per command
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int         r;
      int         g;
      tmc_legal_t act;
      tmc_legal_t rd;
      tmc_legal_t wr;
      tmc_legal_t pre;
      logic       live;
      r = b >> (BG_W + BA_W);
      g = b >> BA_W;
      act             = bank_act_legal[b] & bg_act_legal[g] & rank_act_legal[r] & faw_legal[r]
                      & rank_any_legal[r] & ca_legal;
      rd = bank_col_legal[b] & bg_rd_legal[g] & rank_rd_legal[r] & rank_any_legal[r] & ca_legal;
      wr = bank_col_legal[b] & bg_wr_legal[g] & rank_wr_legal[r] & rank_any_legal[r] & ca_legal;
      pre = bank_pre_legal[b] & rank_any_legal[r] & ca_legal;
      live = bank_on[b] && awake_nxt[r];
      act_mask_nxt[b] = live ? act.mask : '0;
      rd_mask_nxt[b] = live ? rd.mask : '0;
      wr_mask_nxt[b] = live ? wr.mask : '0;
      pre_mask_nxt[b] = live ? pre.mask : '0;
      act_soon_nxt[b] = live && act.soon;
      rd_soon_nxt[b] = live && rd.soon;
      wr_soon_nxt[b] = live && wr.soon;
      pre_soon_nxt[b] = live && pre.soon;
    end

    for (int r = 0; r < MAX_RANKS; r++) begin
      logic [NUM_PHASES-1:0] exit;
      logic [NUM_PHASES-1:0] any;
      logic [NUM_PHASES-1:0] idle;
      logic [NUM_PHASES-1:0] sleep;
      exit                   = rank_on[r] ? rank_any_legal[r].mask & ca_legal.mask : '0;
      any                    = awake_nxt[r] ? exit : '0;
      idle                   = any & rank_idle_legal[r].mask;

      // REF, PDE and SRE wait for the alert quiet time, and the entries for the end of the bursts
      sleep                  = idle & rank_quiet_legal[r].mask & rank_pden_legal[r].mask;
      rank_mask_nxt[r].prea  = any & rank_preall_legal[r].mask;
      rank_mask_nxt[r].refab = idle & rank_quiet_legal[r].mask;
      rank_mask_nxt[r].rfm   = idle;
      rank_mask_nxt[r].pde   = sleep;
      rank_mask_nxt[r].sre   = sleep;
      rank_mask_nxt[r].mrw   = any & rank_mode_legal[r].mask;
      rank_mask_nxt[r].mrr   = any & rank_rd_legal[r].mask & rank_mode_legal[r].mask;
      rank_mask_nxt[r].mpc   = any & rank_mode_legal[r].mask;
      rank_mask_nxt[r].pdx   = down_nxt[r] ? exit : '0;
      rank_mask_nxt[r].srx   = self_nxt[r] ? exit : '0;
      for (int a = 0; a < NUM_BAS; a++) begin
        rank_mask_nxt[r].refsb[a] = any & ba_idle_legal[r*NUM_BAS+a].mask
                                  & rank_refsb_legal[r].mask & rank_quiet_legal[r].mask;
      end
      quiet_nxt[r] = rank_quiet_legal[r].mask[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_act_mask  <= '0;
      o_rd_mask   <= '0;
      o_wr_mask   <= '0;
      o_pre_mask  <= '0;
      o_rank_mask <= '0;
      o_ca_mask   <= '1;
      o_act_soon  <= '0;
      o_rd_soon   <= '0;
      o_wr_soon   <= '0;
      o_pre_soon  <= '0;
      o_quiet     <= '0;
    end else begin
      o_act_mask  <= act_mask_nxt;
      o_rd_mask   <= rd_mask_nxt;
      o_wr_mask   <= wr_mask_nxt;
      o_pre_mask  <= pre_mask_nxt;
      o_rank_mask <= rank_mask_nxt;
      o_ca_mask   <= ca_legal.mask;
      o_act_soon  <= act_soon_nxt;
      o_rd_soon   <= rd_soon_nxt;
      o_wr_soon   <= wr_soon_nxt;
      o_pre_soon  <= pre_soon_nxt;
      o_quiet     <= quiet_nxt;
    end
  end

`ifndef SYNTHESIS
  logic prev_spill_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_spill_r <= 1'b0;
    end else begin
      prev_spill_r <= !ca_legal.mask[0];
    end
  end

  logic slots_overlap;

  always_comb begin
    int col_end;
    int row_end;
    col_end = int'(i_issue[SLOT_COL].cmd.phase) + int'(is_two_ck(i_issue[SLOT_COL].cmd.cmd));
    row_end = int'(i_issue[SLOT_ROW].cmd.phase) + int'(is_two_ck(i_issue[SLOT_ROW].cmd.cmd));
    slots_overlap = i_issue[SLOT_COL].cmd.valid && i_issue[SLOT_ROW].cmd.valid
                 && int'(i_issue[SLOT_COL].cmd.phase) <= row_end
                 && int'(i_issue[SLOT_ROW].cmd.phase) <= col_end;
  end

  a_col_slot_only_column :
  assert property (@(posedge clk) disable iff (!rst_n) i_issue[SLOT_COL].cmd.valid |-> is_column(
    i_issue[SLOT_COL].cmd.cmd
  ))
  else $error("slot 0 carries a command that is not RD, RDA, WR or WRA");

  a_row_slot_no_column :
  assert property (@(posedge clk) disable iff (!rst_n) i_issue[SLOT_ROW].cmd.valid |-> !is_column(
    i_issue[SLOT_ROW].cmd.cmd
  ) && i_issue[SLOT_ROW].cmd.cmd != CMD_NOP)
  else $error("slot 1 carries a column command or a NOP");

  a_no_slot_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !slots_overlap)
  else $error("the two slots overlap on the CA bus");

  a_no_spill_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
    prev_spill_r |-> !(i_issue[SLOT_COL].cmd.valid && i_issue[SLOT_COL].cmd.phase == '0)
      && !(i_issue[SLOT_ROW].cmd.valid && i_issue[SLOT_ROW].cmd.phase == '0))
  else $error("a command uses phase 0 under the spill of a two-CK command");

  a_rank_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!i_issue[SLOT_COL].cmd.valid || rank_on[i_issue[SLOT_COL].cmd.rank])
      && (!i_issue[SLOT_ROW].cmd.valid || rank_on[i_issue[SLOT_ROW].cmd.rank]))
  else $error("command to a rank that is not configured");

  a_ca_mask_only_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n) &o_ca_mask[NUM_PHASES-1:1])
  else $error("CA mask cleared a phase other than 0");
`endif

endmodule
