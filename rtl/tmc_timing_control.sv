// Command decode, group timers and mask fold of the timing engine
//
// The per-bank ACT, PRE and column timers sit beside this module in rows of their own. We pick
// each slot's reloads here, hand the bank rows their reloads and selects, and fold the rows'
// legal phases with the bank-group, rank, bus and tFAW timers into the registered masks.
module tmc_timing_control
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                                             clk,
  input  logic                                             rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // only the rank and bank counts matter here
  input  tmc_cfg_t                                         i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  input  tmc_timing_t                                      i_tim,
  // commands issued in the previous cycle, from the PHY interface's slot register
  input  tmc_issue_t       [NUM_SLOTS-1:0]                 i_issue,
  // legal phases in the coming cycle
  output logic             [NUM_BANKS-1:0][NUM_PHASES-1:0] o_act_mask,
  output logic             [NUM_BANKS-1:0][NUM_PHASES-1:0] o_rd_mask,
  output logic             [NUM_BANKS-1:0][NUM_PHASES-1:0] o_wr_mask,
  output logic             [NUM_BANKS-1:0][NUM_PHASES-1:0] o_pre_mask,
  output tmc_rank_mask_t   [MAX_RANKS-1:0]                 o_rank_mask,
  // ACT phases under tFAW once one more ACT to the rank is counted
  output logic             [MAX_RANKS-1:0][NUM_PHASES-1:0] o_faw_next_mask,
  output logic             [MAX_RANKS-1:0]                 o_faw_next_soon,
  // delays less one cycle, for the issue stage's own correction
  output tmc_delay_t                                       o_delay_next         [NUM_DELAYS],
  // legal within the next two cycles
  output logic             [NUM_BANKS-1:0]                 o_act_soon,
  output logic             [NUM_BANKS-1:0]                 o_rd_soon,
  output logic             [NUM_BANKS-1:0]                 o_wr_soon,
  output logic             [NUM_BANKS-1:0]                 o_pre_soon,
  // alert quiet time over
  output logic             [MAX_RANKS-1:0]                 o_quiet,
  // every timer has run out
  output logic                                             o_settled,
  // bank ACT row
  output tmc_reload_pick_t [NUM_SLOTS-1:0]                 o_bank_act_reload,
  output logic             [NUM_BANKS-1:0]                 o_bank_act_select    [ NUM_SLOTS],
  output logic                                             o_bank_act_first,
  input  tmc_legal_t                                       i_bank_act_aged      [ NUM_BANKS],
  input  tmc_legal_t                                       i_bank_act_legal     [ NUM_BANKS],
  input  logic                                             i_bank_act_settled,
  // bank PRE row
  output tmc_reload_pick_t [NUM_SLOTS-1:0]                 o_bank_pre_reload,
  output logic             [NUM_BANKS-1:0]                 o_bank_pre_select    [ NUM_SLOTS],
  input  tmc_legal_t                                       i_bank_pre_aged      [ NUM_BANKS],
  input  tmc_legal_t                                       i_bank_pre_legal     [ NUM_BANKS],
  input  logic                                             i_bank_pre_settled,
  // bank column row, loaded from the row slot only
  output tmc_reload_pick_t                                 o_bank_column_reload,
  output logic             [NUM_BANKS-1:0]                 o_bank_column_select,
  input  tmc_legal_t                                       i_bank_column_legal  [ NUM_BANKS],
  input  logic                                             i_bank_column_settled
);

  localparam int NUM_RANK_BGS = MAX_RANKS * NUM_BGS_PER_RANK;
  localparam int NUM_RANK_BAS = MAX_RANKS * NUM_BAS;
  localparam int FAW_ACTS = 4;
  localparam int SLOT_COL = 0;
  localparam int SLOT_ROW = 1;
  localparam logic [NUM_SLOTS-1:0] FROM_COL = NUM_SLOTS'(1 << SLOT_COL);
  localparam logic [NUM_SLOTS-1:0] FROM_ROW = NUM_SLOTS'(1 << SLOT_ROW);
  localparam logic [NUM_SLOTS-1:0] FROM_BOTH = FROM_COL | FROM_ROW;

  // the banks of rank 0 with bank address 0, one per bank group
  localparam logic [NUM_BANKS-1:0] SET_BANKS = NUM_BANKS'({NUM_BGS_PER_RANK{NUM_BAS'(1)}});
  localparam logic [NUM_BANKS-1:0] RANK_BANKS = NUM_BANKS'({BANKS_PER_RANK{1'b1}});

  typedef tmc_reload_pick_t [NUM_SLOTS-1:0] slot_reload_t;

  tmc_delay_t delay[NUM_DELAYS];
  // verilator lint_off UNUSEDSIGNAL
  // each slot reloads only from the commands it may carry
  tmc_decoded_t col;
  tmc_decoded_t row;
  // verilator lint_on UNUSEDSIGNAL
  tmc_reload_pick_t slot_pick[NUM_SLOTS][NUM_DELAYS];

  // reloads picked once per slot
  slot_reload_t bank_act_reload;
  slot_reload_t bank_col_reload;
  slot_reload_t bank_pre_reload;
  slot_reload_t bg_act_reload;
  slot_reload_t bg_rd_reload;
  slot_reload_t bg_wr_reload;
  slot_reload_t rank_act_reload;
  slot_reload_t rank_any_reload;
  slot_reload_t rank_mode_reload;
  slot_reload_t rank_refsb_reload;
  slot_reload_t rank_quiet_reload;
  slot_reload_t rank_pden_reload;
  tmc_reload_pick_t col_act;
  tmc_reload_pick_t col_pre;
  tmc_reload_pick_t row_act;
  tmc_reload_pick_t row_pre;
  tmc_reload_pick_t col_rd_same;
  tmc_reload_pick_t col_rd_other;
  tmc_reload_pick_t col_wr_same;
  tmc_reload_pick_t col_wr_other;
  tmc_reload_pick_t row_rd_same;
  tmc_reload_pick_t row_rd_other;
  tmc_reload_pick_t row_wr_same;
  tmc_reload_pick_t row_wr_other;
  logic row_opens_bank;
  logic bank_act_first;
  logic quiet_first;
  logic pden_first;

  // timers each slot applies to
  logic [NUM_BANKS-1:0] col_bank_hit;
  logic [NUM_BANKS-1:0] row_bank_hit;
  logic [NUM_BANKS-1:0] row_act_hit;
  logic [NUM_RANK_BGS-1:0] col_bg_hit;
  logic [NUM_RANK_BGS-1:0] row_bg_hit;
  logic [MAX_RANKS-1:0] col_rank_hit;
  logic [MAX_RANKS-1:0] row_rank_hit;
  logic [NUM_BANKS-1:0] bank_act_select[NUM_SLOTS];
  logic [NUM_BANKS-1:0] bank_col_select[NUM_SLOTS];
  logic [NUM_BANKS-1:0] bank_pre_select[NUM_SLOTS];
  logic [NUM_RANK_BGS-1:0] bg_act_select[NUM_SLOTS];
  logic [NUM_RANK_BGS-1:0] bg_col_select[NUM_SLOTS];
  logic [MAX_RANKS-1:0] rank_select[NUM_SLOTS];

  // reloads of the rank data bus timers and of the idle groups
  slot_reload_t ba_idle_load[NUM_RANK_BAS];
  slot_reload_t rank_rd_load[MAX_RANKS];
  slot_reload_t rank_wr_load[MAX_RANKS];
  slot_reload_t rank_idle_load[MAX_RANKS];
  slot_reload_t rank_preall_load[MAX_RANKS];
  logic [MAX_RANKS-1:0] rank_rd_first;
  logic [MAX_RANKS-1:0] rank_wr_first;

  // legal phases of the timers for the coming cycle
  tmc_legal_t bank_act_aged[NUM_BANKS];
  tmc_legal_t bank_pre_aged[NUM_BANKS];
  tmc_legal_t bank_act_legal[NUM_BANKS];
  tmc_legal_t bank_col_legal[NUM_BANKS];
  tmc_legal_t bank_pre_legal[NUM_BANKS];
  tmc_legal_t bg_act_legal[NUM_RANK_BGS];
  tmc_legal_t bg_rd_legal[NUM_RANK_BGS];
  tmc_legal_t bg_wr_legal[NUM_RANK_BGS];
  tmc_legal_t ba_idle_legal[NUM_RANK_BAS];
  tmc_legal_t rank_act_legal[MAX_RANKS];
  tmc_legal_t rank_rd_legal[MAX_RANKS];
  tmc_legal_t rank_wr_legal[MAX_RANKS];
  tmc_legal_t rank_any_legal[MAX_RANKS];
  tmc_legal_t rank_mode_legal[MAX_RANKS];
  tmc_legal_t rank_idle_legal[MAX_RANKS];
  tmc_legal_t rank_refsb_legal[MAX_RANKS];
  tmc_legal_t rank_preall_legal[MAX_RANKS];
  tmc_legal_t rank_quiet_legal[MAX_RANKS];
  tmc_legal_t rank_pden_legal[MAX_RANKS];
  tmc_legal_t faw_legal[MAX_RANKS];
  tmc_legal_t faw_next_legal[MAX_RANKS];

  // every timer of a row at zero before this cycle's reloads
  logic bank_act_settled;
  logic bank_pre_settled;
  logic bank_col_settled;
  logic bg_act_settled;
  logic bg_rd_settled;
  logic bg_wr_settled;
  logic rank_act_settled;
  logic rank_any_settled;
  logic rank_mode_settled;
  logic rank_refsb_settled;
  logic rank_quiet_settled;
  logic rank_pden_settled;
  logic [MAX_RANKS-1:0] bus_settled;

  // partial folds shared by the banks of a rank or bank group
  tmc_legal_t rank_act_part[MAX_RANKS];
  tmc_legal_t rank_rd_part[MAX_RANKS];
  tmc_legal_t rank_wr_part[MAX_RANKS];
  tmc_legal_t rank_pre_part[MAX_RANKS];
  tmc_legal_t bg_act_part[NUM_RANK_BGS];
  tmc_legal_t bg_rd_part[NUM_RANK_BGS];
  tmc_legal_t bg_wr_part[NUM_RANK_BGS];

  // tFAW: earliest next ACT allowed by each of the last four ACTs, newest first
  logic [MAX_RANKS-1:0][FAW_ACTS-1:0][CNT_W-1:0] faw_r;
  logic [MAX_RANKS-1:0][FAW_ACTS-1:0][CNT_W-1:0] faw_nxt;

  logic [MAX_RANKS-1:0] rank_on;
  logic [MAX_RANKS-1:0] rank_live;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] act_mask_nxt;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] rd_mask_nxt;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] wr_mask_nxt;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] pre_mask_nxt;
  logic [NUM_BANKS-1:0] act_soon_nxt;
  logic [NUM_BANKS-1:0] rd_soon_nxt;
  logic [NUM_BANKS-1:0] wr_soon_nxt;
  logic [NUM_BANKS-1:0] pre_soon_nxt;
  tmc_rank_mask_t [MAX_RANKS-1:0] rank_mask_nxt;
  logic [MAX_RANKS-1:0][NUM_PHASES-1:0] faw_next_nxt;
  logic [MAX_RANKS-1:0] faw_next_soon_nxt;
  logic [MAX_RANKS-1:0] quiet_nxt;

  tmc_timing_table u_table (
    .clk         (clk),
    .i_tim       (i_tim),
    .o_delay     (delay),
    .o_delay_next(o_delay_next)
  );

  // decode and phase add
  always_comb begin
    col = decode(i_issue[SLOT_COL].cmd);
    row = decode(i_issue[SLOT_ROW].cmd);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      /*verilator unroll_disable*/
      for (int k = 0; k < NUM_DELAYS; k++) begin
        slot_pick[s][k] = reload_at(delay[k], i_issue[s].cmd.phase);
      end
    end
  end

  function automatic tmc_reload_pick_t col_reload(logic cond, tmc_delay_e kind);
    tmc_reload_pick_t pick;
    pick.load  = cond;
    pick.value = cond ? slot_pick[SLOT_COL][kind].value : '0;
    pick.legal = cond ? slot_pick[SLOT_COL][kind].legal : '0;
    return pick;
  endfunction

  function automatic tmc_reload_pick_t row_reload(logic cond, tmc_delay_e kind);
    tmc_reload_pick_t pick;
    pick.load  = cond;
    pick.value = cond ? slot_pick[SLOT_ROW][kind].value : '0;
    pick.legal = cond ? slot_pick[SLOT_ROW][kind].legal : '0;
    return pick;
  endfunction

  function automatic tmc_reload_pick_t gate(tmc_reload_pick_t pick, logic enable);
    tmc_reload_pick_t gated;
    gated      = pick;
    gated.load = pick.load && enable;
    return gated;
  endfunction

  // legal phases of a group of timers, with the group's own reloads ANDed in
  function automatic tmc_legal_t applied(tmc_legal_t aged, slot_reload_t loads);
    tmc_legal_t legal;
    legal = aged;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (loads[s].load) begin
        legal = legal & loads[s].legal;
      end
    end
    return legal;
  endfunction

  // Slot 0 carries only column commands and slot 1 only row and maintenance commands, so each
  // reload is decoded from the one slot that can hold its command. A slot holds one command, so
  // its reload value for a kind of timer is the same for every timer of that kind.
  always_comb begin
    // column slot
    col_act = col_reload(col.rda, DLY_RDA_ACT) | col_reload(col.wra, DLY_WRA_ACT);
    col_pre = col_reload(col.rd, DLY_RTP) | col_reload(col.wr, DLY_WR_PRE);
    bank_act_reload[SLOT_COL] = col_act;
    bank_pre_reload[SLOT_COL] = col_pre;
    bank_col_reload[SLOT_COL] = '0;
    bg_act_reload[SLOT_COL] = '0;
    bg_rd_reload[SLOT_COL] = col_reload(col.rd, DLY_CCD_L) | col_reload(col.wr, DLY_WTR_L);
    bg_wr_reload[SLOT_COL] = col_reload(col.wr, DLY_CCD_L_WR);
    col_rd_same = col_reload(col.rd, DLY_CCD_S) | col_reload(col.wr, DLY_WTR_S);
    col_rd_other = col_reload(col.rd, DLY_RR_RANK) | col_reload(col.wr, DLY_WTR_RANK);
    col_wr_same = col_reload(col.wr, DLY_CCD_S) | col_reload(col.rd, DLY_RTW);
    col_wr_other = col_reload(col.wr, DLY_RR_RANK) | col_reload(col.rd, DLY_RTW_RANK);
    rank_act_reload[SLOT_COL] = '0;
    rank_any_reload[SLOT_COL] = '0;
    rank_mode_reload[SLOT_COL] = '0;
    rank_refsb_reload[SLOT_COL] = '0;
    rank_quiet_reload[SLOT_COL] = col_reload(col.rda, DLY_QUIET_RDA) |
      col_reload(col.wra, DLY_QUIET_WRA);
    rank_pden_reload[SLOT_COL] = col_reload(col.rd, DLY_RDPDEN) | col_reload(col.wr, DLY_WRPDEN);

    // row slot
    row_act = row_reload(row.act, DLY_RC) | row_reload(row.prepb || row.preab, DLY_RP) |
      row_reload(row.refsb, DLY_RFCSB);
    row_pre = row_reload(row.act, DLY_RAS);
    bank_act_reload[SLOT_ROW] = row_act;
    bank_col_reload[SLOT_ROW] = row_reload(row.act, DLY_RCD);
    bank_pre_reload[SLOT_ROW] = row_pre;
    bg_act_reload[SLOT_ROW] = row_reload(row.act, DLY_RRD_L);
    bg_rd_reload[SLOT_ROW] = '0;
    bg_wr_reload[SLOT_ROW] = '0;
    row_rd_same = row_reload(row.mrr, DLY_CCD_S);
    row_rd_other = row_reload(row.mrr, DLY_RR_RANK);
    row_wr_same = row_reload(row.mrr, DLY_RTW);
    row_wr_other = row_reload(row.mrr, DLY_RTW_RANK);
    rank_act_reload[SLOT_ROW] = row_reload(row.act, DLY_RRD_S) | row_reload(row.refsb, DLY_REFSBRD);
    rank_any_reload[SLOT_ROW] = row_reload(row.mrw, DLY_MRW) | row_reload(row.mrr, DLY_MRR) |
      row_reload(row.pdx, DLY_XP) | row_reload(row.srx, DLY_XS) |
      row_reload(row.pde || row.sre, DLY_CPDED) | row_reload(row.refab, DLY_RFC) |
      row_reload(row.rfm, DLY_RFM);
    rank_mode_reload[SLOT_ROW] = row_reload(row.mrw || row.mpc, DLY_MRD);
    rank_refsb_reload[SLOT_ROW] = row_reload(row.refsb, DLY_REFSBRD);
    rank_quiet_reload[SLOT_ROW] = row_reload(row.act || row.prepb || row.preab, DLY_QUIET);
    rank_pden_reload[SLOT_ROW] = row_reload(row.mrr, DLY_RDPDEN);
    row_opens_bank = row.act || row.prepb;

    // larger reload where both slots load the same timer
    bank_act_first = col_act.value >= row_act.value;
    quiet_first = rank_quiet_reload[SLOT_COL].value >= rank_quiet_reload[SLOT_ROW].value;
    pden_first = rank_pden_reload[SLOT_COL].value >= rank_pden_reload[SLOT_ROW].value;
  end

  // the banks and bank groups each slot addresses
  always_comb begin
    col_bank_hit = NUM_BANKS'(1) << {col.rank, col.bg, col.ba};
    row_bank_hit = NUM_BANKS'(1) << {row.rank, row.bg, row.ba};
    col_bg_hit   = NUM_RANK_BGS'(1) << {col.rank, col.bg};
    row_bg_hit   = NUM_RANK_BGS'(1) << {row.rank, row.bg};

    // PREab closes the rank and REFsb one bank address in every bank group
    row_act_hit  = row_opens_bank ? row_bank_hit : '0;
    if (row.preab) begin
      row_act_hit |= RANK_BANKS << (row.rank * BANKS_PER_RANK);
    end
    if (row.refsb) begin
      row_act_hit |= SET_BANKS << (row.rank * BANKS_PER_RANK + int'(row.ba));
    end

    bank_act_select[SLOT_COL] = col_bank_hit;
    bank_act_select[SLOT_ROW] = row_act_hit;
    bank_col_select[SLOT_COL] = '0;
    bank_col_select[SLOT_ROW] = row_bank_hit;
    bank_pre_select[SLOT_COL] = col_bank_hit;
    bank_pre_select[SLOT_ROW] = row_bank_hit;
    bg_act_select[SLOT_COL]   = '0;
    bg_act_select[SLOT_ROW]   = row_bg_hit;
    bg_col_select[SLOT_COL]   = col_bg_hit;
    bg_col_select[SLOT_ROW]   = '0;
    rank_select[SLOT_COL]     = col_rank_hit;
    rank_select[SLOT_ROW]     = row_rank_hit;
  end

  // per bank address across the bank groups of a rank, for REFsb
  always_comb begin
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
  end

  // per rank
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic col_same;
      logic row_same;
      col_same                      = col.rank == RANK_W'(r);
      row_same                      = row.rank == RANK_W'(r);
      col_rank_hit[r]               = col_same;
      row_rank_hit[r]               = row_same;

      // column and data bus, with rank switch and turnaround
      rank_rd_load[r][SLOT_COL]     = col_same ? col_rd_same : col_rd_other;
      rank_rd_load[r][SLOT_ROW]     = row_same ? row_rd_same : row_rd_other;
      rank_wr_load[r][SLOT_COL]     = col_same ? col_wr_same : col_wr_other;
      rank_wr_load[r][SLOT_ROW]     = row_same ? row_wr_same : row_wr_other;

      // every bank of the rank, for the all-bank commands
      rank_idle_load[r][SLOT_COL]   = gate(col_act, col_same);
      rank_idle_load[r][SLOT_ROW]   = gate(row_act, row_same);
      rank_preall_load[r][SLOT_COL] = gate(col_pre, col_same);
      rank_preall_load[r][SLOT_ROW] = gate(row_pre, row_same);
    end
  end

  // larger data bus reload where both slots load a rank
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_rd_first[r] = rank_rd_load[r][SLOT_COL].value >= rank_rd_load[r][SLOT_ROW].value;
      rank_wr_first[r] = rank_wr_load[r][SLOT_COL].value >= rank_wr_load[r][SLOT_ROW].value;
    end
  end

  // bank rows
  assign o_bank_act_reload    = bank_act_reload;
  assign o_bank_act_select    = bank_act_select;
  assign o_bank_act_first     = bank_act_first;
  assign bank_act_aged        = i_bank_act_aged;
  assign bank_act_legal       = i_bank_act_legal;
  assign bank_act_settled     = i_bank_act_settled;

  assign o_bank_pre_reload    = bank_pre_reload;
  assign o_bank_pre_select    = bank_pre_select;
  assign bank_pre_aged        = i_bank_pre_aged;
  assign bank_pre_legal       = i_bank_pre_legal;
  assign bank_pre_settled     = i_bank_pre_settled;

  assign o_bank_column_reload = bank_col_reload[SLOT_ROW];
  assign o_bank_column_select = bank_col_select[SLOT_ROW];
  assign bank_col_legal       = i_bank_column_legal;
  assign bank_col_settled     = i_bank_column_settled;

  // group timers
  // verilator lint_off PINCONNECTEMPTY
  // only the bank ACT and PRE timers are grouped
  tmc_timing_timer #(
    .COUNT(NUM_RANK_BGS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_ROW)
  ) u_bg_act (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (bg_act_reload),
    .i_select      (bg_act_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (bg_act_legal),
    .o_settled_aged(bg_act_settled)
  );

  tmc_timing_timer #(
    .COUNT(NUM_RANK_BGS),
    .WIDTH(CNT_W),
    .LOADS(FROM_COL)
  ) u_bg_rd (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (bg_rd_reload),
    .i_select      (bg_col_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (bg_rd_legal),
    .o_settled_aged(bg_rd_settled)
  );

  tmc_timing_timer #(
    .COUNT(NUM_RANK_BGS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_COL)
  ) u_bg_wr (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (bg_wr_reload),
    .i_select      (bg_col_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (bg_wr_legal),
    .o_settled_aged(bg_wr_settled)
  );

  tmc_timing_timer #(
    .COUNT(MAX_RANKS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_ROW)
  ) u_rank_act (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (rank_act_reload),
    .i_select      (rank_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (rank_act_legal),
    .o_settled_aged(rank_act_settled)
  );

  // maintenance and power
  tmc_timing_timer #(
    .COUNT(MAX_RANKS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_ROW)
  ) u_rank_any (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (rank_any_reload),
    .i_select      (rank_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (rank_any_legal),
    .o_settled_aged(rank_any_settled)
  );

  tmc_timing_timer #(
    .COUNT(MAX_RANKS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_ROW)
  ) u_rank_mode (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (rank_mode_reload),
    .i_select      (rank_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (rank_mode_legal),
    .o_settled_aged(rank_mode_settled)
  );

  tmc_timing_timer #(
    .COUNT(MAX_RANKS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_ROW)
  ) u_rank_refsb (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (rank_refsb_reload),
    .i_select      (rank_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (rank_refsb_legal),
    .o_settled_aged(rank_refsb_settled)
  );

  // alert quiet time, from every row open and close
  tmc_timing_timer #(
    .COUNT(MAX_RANKS),
    .WIDTH(CNT_W),
    .LOADS(FROM_BOTH)
  ) u_rank_quiet (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (rank_quiet_reload),
    .i_select      (rank_select),
    .i_first_wins  (quiet_first),
    .o_legal_aged  (),
    .o_legal_nxt   (rank_quiet_legal),
    .o_settled_aged(rank_quiet_settled)
  );

  // power-down entry after RD, MRR and WR
  tmc_timing_timer #(
    .COUNT(MAX_RANKS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_BOTH)
  ) u_rank_pden (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (rank_pden_reload),
    .i_select      (rank_select),
    .i_first_wins  (pden_first),
    .o_legal_aged  (),
    .o_legal_nxt   (rank_pden_legal),
    .o_settled_aged(rank_pden_settled)
  );

  // Column commands load the data bus timers of both ranks with different values, so each rank
  // has its own row of one.
  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank_bus
    logic       [0:0] every      [NUM_SLOTS];
    tmc_legal_t       rd_legal   [        1];
    tmc_legal_t       wr_legal   [        1];
    logic             rd_settled;
    logic             wr_settled;

    assign every = '{default: 1'b1};

    tmc_timing_timer #(
      .COUNT(1),
      .WIDTH(CNT_W),
      .LOADS(FROM_BOTH)
    ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_reload      (rank_rd_load[r]),
      .i_select      (every),
      .i_first_wins  (rank_rd_first[r]),
      .o_legal_aged  (),
      .o_legal_nxt   (rd_legal),
      .o_settled_aged(rd_settled)
    );

    tmc_timing_timer #(
      .COUNT(1),
      .WIDTH(CNT_W),
      .LOADS(FROM_BOTH)
    ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_reload      (rank_wr_load[r]),
      .i_select      (every),
      .i_first_wins  (rank_wr_first[r]),
      .o_legal_aged  (),
      .o_legal_nxt   (wr_legal),
      .o_settled_aged(wr_settled)
    );

    assign rank_rd_legal[r] = rd_legal[0];
    assign rank_wr_legal[r] = wr_legal[0];
    assign bus_settled[r]   = rd_settled && wr_settled;
  end
  // verilator lint_on PINCONNECTEMPTY

  // All banks of a set or a rank see the same reload from a slot, so a group timer would only
  // repeat the largest of its bank timers. We AND the bank masks before this cycle's reloads and
  // apply the group's reloads once.
  always_comb begin
    for (int i = 0; i < NUM_RANK_BAS; i++) begin
      tmc_legal_t aged;
      aged = LEGAL_ALL;
      for (int g = 0; g < NUM_BGS_PER_RANK; g++) begin
        aged = aged & bank_act_aged[(i>>BA_W)*BANKS_PER_RANK+g*NUM_BAS+i%NUM_BAS];
      end
      ba_idle_legal[i] = applied(aged, ba_idle_load[i]);
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      tmc_legal_t idle_aged;
      tmc_legal_t preall_aged;
      idle_aged   = LEGAL_ALL;
      preall_aged = LEGAL_ALL;
      /*verilator unroll_disable*/
      for (int b = r * BANKS_PER_RANK; b < (r + 1) * BANKS_PER_RANK; b++) begin
        idle_aged   = idle_aged & bank_act_aged[b];
        preall_aged = preall_aged & bank_pre_aged[b];
      end
      rank_idle_legal[r]   = applied(idle_aged, rank_idle_load[r]);
      rank_preall_legal[r] = applied(preall_aged, rank_preall_load[r]);
    end
  end

  // tFAW window: a new ACT pushes the list, and the fourth newest gates the next ACT
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic act_here;
      act_here = row.act && row.rank == RANK_W'(r);
      for (int i = 0; i < FAW_ACTS; i++) begin
        faw_nxt[r][i] = count_after_cycle(faw_r[r][i]);
      end
      if (act_here) begin
        faw_nxt[r][0] = slot_pick[SLOT_ROW][DLY_FAW].value;
        for (int i = 1; i < FAW_ACTS; i++) begin
          faw_nxt[r][i] = count_after_cycle(faw_r[r][i-1]);
        end
      end
      faw_legal[r] = act_here ? legal_after_cycle(faw_r[r][FAW_ACTS-2]) :
        legal_after_cycle(faw_r[r][FAW_ACTS-1]);
      faw_next_legal[r] = act_here ? legal_after_cycle(faw_r[r][FAW_ACTS-3]) :
        legal_after_cycle(faw_r[r][FAW_ACTS-2]);
      faw_next_nxt[r] = faw_next_legal[r].mask;
      faw_next_soon_nxt[r] = faw_next_legal[r].soon;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      faw_r <= '0;
    end else begin
      faw_r <= faw_nxt;
    end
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
      if (row.rank == RANK_W'(r)) begin
        if (row.pde) begin
          down_nxt[r] = 1'b1;
        end
        if (row.pdx) begin
          down_nxt[r] = 1'b0;
        end
        if (row.sre) begin
          self_nxt[r] = 1'b1;
        end
        if (row.srx) begin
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
  //
  // A timer's count is zero after the cycle when it was zero before and every reload that applies
  // to it is zero. A slot's reload is the same for the whole row and always selects at least one
  // timer, so one check per slot and row stands for all of them. This keeps the issue phase a few
  // gates from o_settled.
  localparam int NUM_ROWS = 12;
  localparam int NUM_RANK_TERMS = 3 + 2 * NUM_SLOTS;

  logic [ NUM_ROWS-1:0]                     rows_settled;
  logic [NUM_SLOTS-1:0][      NUM_ROWS-1:0] reloads_zero;
  logic [MAX_RANKS-1:0][NUM_RANK_TERMS-1:0] rank_terms;
  logic                                     settled_nxt;

  // verilator lint_off UNUSEDSIGNAL
  // only the load and phase 0 matter here
  function automatic logic zero_reload(tmc_reload_pick_t pick);
    return !pick.load || pick.legal.mask[0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    rows_settled = {
      bank_act_settled,
      bank_pre_settled,
      bank_col_settled,
      bg_act_settled,
      bg_rd_settled,
      bg_wr_settled,
      rank_act_settled,
      rank_any_settled,
      rank_mode_settled,
      rank_refsb_settled,
      rank_quiet_settled,
      rank_pden_settled
    };

    for (int s = 0; s < NUM_SLOTS; s++) begin
      reloads_zero[s] = {
        zero_reload(bank_act_reload[s]),
        zero_reload(bank_pre_reload[s]),
        zero_reload(bank_col_reload[s]),
        zero_reload(bg_act_reload[s]),
        zero_reload(bg_rd_reload[s]),
        zero_reload(bg_wr_reload[s]),
        zero_reload(rank_act_reload[s]),
        zero_reload(rank_any_reload[s]),
        zero_reload(rank_mode_reload[s]),
        zero_reload(rank_refsb_reload[s]),
        zero_reload(rank_quiet_reload[s]),
        zero_reload(rank_pden_reload[s])
      };
    end

    // data bus and tFAW of each rank
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic                act_here;
      logic [FAW_ACTS-1:0] faw_zero;
      act_here = row.act && row.rank == RANK_W'(r);
      for (int i = 0; i < FAW_ACTS; i++) begin
        faw_zero[i] = count_after_cycle(faw_r[r][i]) == '0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        rank_terms[r][2*s]   = zero_reload(rank_rd_load[r][s]);
        rank_terms[r][2*s+1] = zero_reload(rank_wr_load[r][s]);
      end
      rank_terms[r][2*NUM_SLOTS] = bus_settled[r];

      // an ACT pushes its own entry and drops the oldest
      rank_terms[r][2*NUM_SLOTS+1] = &faw_zero[FAW_ACTS-2:0];
      rank_terms[r][2*NUM_SLOTS+2] = act_here ? slot_pick[SLOT_ROW][DLY_FAW].value == '0 :
        faw_zero[FAW_ACTS-1];
    end

    settled_nxt = &rows_settled && &reloads_zero && &rank_terms;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_settled <= 1'b0;
    end else begin
      o_settled <= settled_nxt;
    end
  end

  // present and awake ranks
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_on[r] = (r == 0) || i_cfg.two_ranks;
    end
    rank_live = rank_on & awake_nxt;
  end

  // fold per rank and command
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      tmc_legal_t                  live;
      tmc_legal_t                  any;
      logic       [NUM_PHASES-1:0] exit;
      logic       [NUM_PHASES-1:0] awake;
      logic       [NUM_PHASES-1:0] idle;
      logic       [NUM_PHASES-1:0] sleep;
      live                   = rank_live[r] ? LEGAL_ALL : '0;
      any                    = rank_any_legal[r];

      // shared by every bank of the rank
      rank_act_part[r]       = rank_act_legal[r] & faw_legal[r] & any & live;
      rank_rd_part[r]        = rank_rd_legal[r] & any & live;
      rank_wr_part[r]        = rank_wr_legal[r] & any & live;
      rank_pre_part[r]       = any & live;

      exit                   = rank_on[r] ? any.mask : '0;
      awake                  = awake_nxt[r] ? exit : '0;
      idle                   = awake & rank_idle_legal[r].mask;

      // REF, PDE and SRE wait for the alert quiet time, and the entries for the end of the bursts
      sleep                  = idle & rank_quiet_legal[r].mask & rank_pden_legal[r].mask;
      rank_mask_nxt[r].prea  = awake & rank_preall_legal[r].mask;
      rank_mask_nxt[r].refab = idle & rank_quiet_legal[r].mask;
      rank_mask_nxt[r].rfm   = idle;
      rank_mask_nxt[r].pde   = sleep;
      rank_mask_nxt[r].sre   = sleep;
      rank_mask_nxt[r].mrw   = awake & rank_mode_legal[r].mask;
      rank_mask_nxt[r].mrr   = awake & rank_rd_legal[r].mask & rank_mode_legal[r].mask;
      rank_mask_nxt[r].mpc   = awake & rank_mode_legal[r].mask;
      rank_mask_nxt[r].pdx   = down_nxt[r] ? exit : '0;
      rank_mask_nxt[r].srx   = self_nxt[r] ? exit : '0;
      for (int a = 0; a < NUM_BAS; a++) begin
        rank_mask_nxt[r].refsb[a] = awake & ba_idle_legal[r*NUM_BAS+a].mask
                                  & rank_refsb_legal[r].mask & rank_quiet_legal[r].mask;
      end
      quiet_nxt[r] = rank_quiet_legal[r].mask[0];
    end
  end

  // fold per bank group and bank
  always_comb begin
    for (int g = 0; g < NUM_RANK_BGS; g++) begin
      bg_act_part[g] = bg_act_legal[g] & rank_act_part[g>>BG_W];
      bg_rd_part[g]  = bg_rd_legal[g] & rank_rd_part[g>>BG_W];
      bg_wr_part[g]  = bg_wr_legal[g] & rank_wr_part[g>>BG_W];
    end
    /*verilator unroll_disable*/
    for (int b = 0; b < NUM_BANKS; b++) begin
      tmc_legal_t present;
      tmc_legal_t act;
      tmc_legal_t rd;
      tmc_legal_t wr;
      tmc_legal_t pre;

      // the upper half of the bank addresses is absent with 16 banks
      present         = (i_cfg.banks32 || !b[BA_W-1]) ? LEGAL_ALL : '0;
      act             = bank_act_legal[b] & bg_act_part[b>>BA_W] & present;
      rd              = bank_col_legal[b] & bg_rd_part[b>>BA_W] & present;
      wr              = bank_col_legal[b] & bg_wr_part[b>>BA_W] & present;
      pre             = bank_pre_legal[b] & rank_pre_part[b>>(BG_W+BA_W)] & present;
      act_mask_nxt[b] = act.mask;
      rd_mask_nxt[b]  = rd.mask;
      wr_mask_nxt[b]  = wr.mask;
      pre_mask_nxt[b] = pre.mask;
      act_soon_nxt[b] = act.soon;
      rd_soon_nxt[b]  = rd.soon;
      wr_soon_nxt[b]  = wr.soon;
      pre_soon_nxt[b] = pre.soon;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_act_mask      <= '0;
      o_rd_mask       <= '0;
      o_wr_mask       <= '0;
      o_pre_mask      <= '0;
      o_rank_mask     <= '0;
      o_act_soon      <= '0;
      o_rd_soon       <= '0;
      o_wr_soon       <= '0;
      o_pre_soon      <= '0;
      o_quiet         <= '0;
      o_faw_next_mask <= '0;
      o_faw_next_soon <= '0;
    end else begin
      o_act_mask      <= act_mask_nxt;
      o_rd_mask       <= rd_mask_nxt;
      o_wr_mask       <= wr_mask_nxt;
      o_pre_mask      <= pre_mask_nxt;
      o_rank_mask     <= rank_mask_nxt;
      o_act_soon      <= act_soon_nxt;
      o_rd_soon       <= rd_soon_nxt;
      o_wr_soon       <= wr_soon_nxt;
      o_pre_soon      <= pre_soon_nxt;
      o_quiet         <= quiet_nxt;
      o_faw_next_mask <= faw_next_nxt;
      o_faw_next_soon <= faw_next_soon_nxt;
    end
  end

`ifndef SYNTHESIS
  logic prev_spill_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_spill_r <= 1'b0;
    end else begin
      prev_spill_r <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_issue[s].cmd.valid && is_two_ck(
            i_issue[s].cmd.cmd
          ) && i_issue[s].cmd.phase == PHASE_W'(NUM_PHASES - 1)) begin
          prev_spill_r <= 1'b1;
        end
      end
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

`endif

endmodule
