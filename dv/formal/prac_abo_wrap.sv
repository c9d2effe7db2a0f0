// Proof harness for the ABO window: two ranks of two banks, small timings, and an
// independent copy of the window rule per rank. Its rules are listed in prac_abo.sby.
module prac_abo_wrap
  import tmc_pkg::*;
(
  input logic       clk,
  input logic       i_alert,
  input logic [1:0] i_limit,
  input logic [1:0] i_count_sel,
  // traffic choices
  input logic       i_col,
  input logic       i_col_rank,
  input logic       i_col_bank,
  input logic [1:0] i_col_kind,
  input logic [2:0] i_col_phase,
  input logic       i_row,
  input logic       i_row_rank,
  input logic       i_row_bank,
  input logic       i_row_pre,
  input logic [2:0] i_row_phase,
  input logic       i_ref,
  input logic       i_ref_rank,
  input logic [2:0] i_ref_phase
);

  // timings in CK
  localparam int T_RCD = 3;
  localparam int T_RP = 5;
  localparam int T_RAS = 6;
  localparam int T_RC = 11;
  localparam int T_RTP = 3;
  localparam int CWL = 2;
  localparam int T_WR = 4;
  localparam int T_RFM = 12;
  localparam int T_RFC = 20;
  localparam int T_ABO = 100;
  // Timers hold at most 19 CK and the deadline at most 119 CK. Narrow counters keep the
  // proof short.
  localparam int W = 5;
  localparam int DW = 7;
  localparam int RANKS = 2;
  localparam int BANKS = 2;

  // reset for the first two cycles
  logic [1:0] reset_count = 2'd0;
  logic       rst_n;
  always_ff @(posedge clk) if (reset_count != 2'd2) reset_count <= reset_count + 2'd1;
  assign rst_n = reset_count == 2'd2;

  // settings, free in every cycle: PRAC_CTRL may be written at any time
  logic [1:0] limit;
  logic [2:0] count;
  assign limit = i_limit;
  assign count = i_count_sel == 2'd0 ? 3'd1 : i_count_sel == 2'd1 ? 3'd2 : 3'd4;

  tmc_cfg_t      cfg;
  tmc_timing_t   tim;
  tmc_prac_cfg_t pcfg;
  always_comb begin
    cfg            = '0;
    cfg.two_ranks  = 1'b1;
    tim            = '0;
    tim.t_rcd      = TIM_W'(T_RCD);
    tim.t_rp       = TIM_W'(T_RP);
    tim.t_ras      = TIM_W'(T_RAS);
    tim.t_rc       = TIM_W'(T_RC);
    tim.t_rtp      = TIM_W'(T_RTP);
    tim.cwl        = TIM_W'(CWL);
    tim.t_wr       = TIM_W'(T_WR);
    tim.t_rfm      = TIM_W'(T_RFM);
    tim.t_rfc      = TIM_W'(T_RFC);
    tim.t_abo      = TIM_W'(T_ABO);
    pcfg           = '0;
    pcfg.prac_en   = 1'b1;
    pcfg.rfm_count = count;
    pcfg.act_limit = limit;
  end

  // issue stage commands of this cycle
  tmc_issue_t     [NUM_SLOTS-1:0] issue;
  tmc_maint_src_t                 req;
  tmc_act_gate_t                  gate;
  logic           [MAX_RANKS-1:0] obligation;
  logic           [MAX_RANKS-1:0] abo_start;

  // manager ports
  tmc_issue_t     [NUM_SLOTS-1:0] prac_issue;
  tmc_pwr_e       [MAX_RANKS-1:0] pwr;
  logic           [MAX_RANKS-1:0] wake;
  logic           [         31:0] alert_count;
  logic                           alert_event;
  logic                           throttled;
  logic                           throttle_on;
  logic                           raa_rfm;
  logic                           ts_window;
  logic                           srx_allowed;

  assign pwr = {PWR_AWAKE, PWR_AWAKE};

  tmc_prac u_prac (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_cfg        (cfg),
    .i_tim        (tim),
    .i_prac_cfg   (pcfg),
    .i_alert      (i_alert),
    .i_dram_reset (1'b0),
    .i_issue      (prac_issue),
    .i_act_port   ('0),
    .i_act_scrub  (1'b0),
    .i_pwr        (pwr),
    .o_req        (req),
    .o_gate       (gate),
    .o_obligation (obligation),
    .o_abo_start  (abo_start),
    .o_wake       (wake),
    .o_ts_window  (ts_window),
    .o_srx_allowed(srx_allowed),
    .o_alert_count(alert_count),
    .o_alert_event(alert_event),
    .o_throttled  (throttled),
    .o_throttle_on(throttle_on),
    .o_raa_rfm    (raa_rfm)
  );

  // bank and rank timers: CK still to wait, counted from phase 0 of the current cycle
  logic [RANKS-1:0][BANKS-1:0]        open;
  logic [RANKS-1:0][BANKS-1:0][W-1:0] act_wait;
  logic [RANKS-1:0][BANKS-1:0][W-1:0] pre_wait;
  logic [RANKS-1:0][BANKS-1:0][W-1:0] col_wait;
  logic [RANKS-1:0][    W-1:0]        rank_wait;

  function automatic logic [W-1:0] later(logic [W-1:0] now, int phase, int delay);
    int value = phase + delay - 8;
    int left = int'(now) > 8 ? int'(now) - 8 : 0;
    if (value < 0) value = 0;
    return W'(value > left ? value : left);
  endfunction

  function automatic logic [W-1:0] less8(logic [W-1:0] now);
    return now > W'(8) ? now - W'(8) : '0;
  endfunction

  logic       [    RANKS-1:0][W-1:0] pre_ready;
  logic       [    RANKS-1:0][W-1:0] act_ready;
  logic       [    RANKS-1:0]        any_open;
  logic       [    RANKS-1:0]        drain_now;
  logic                              col_ok;
  logic                              col_wr;
  logic                              col_auto;
  logic                              row_ok;
  logic                              ref_ok;
  logic                              maint_rank;
  logic                              maint_pre;
  logic       [        W-1:0]        maint_wait;
  logic                              maint_legal;
  logic       [          2:0]        maint_phase;
  logic                              maint_go;

  // Issue stage model. The manager takes the slots from the PHY interface's register, so it
  // sees each command a cycle after it issues. The issue stage therefore uses the gate for one
  // more ACT when it sent an ACT to that rank in the previous cycle, does not grant the same
  // request to the same rank again for two cycles, holds a maintenance command for a cycle
  // after any command to its rank, closes a rank for a cycle after a maintenance command to
  // it, and holds a REFab in the start cycle and the one after.
  tmc_issue_t [NUM_SLOTS-1:0]        issue_r;
  logic       [    RANKS-1:0]        act_gate;
  logic       [    RANKS-1:0]        rank_used_r;
  logic       [    RANKS-1:0]        rank_maint_r;
  logic       [    RANKS-1:0]        refab_hold;
  logic       [    RANKS-1:0]        abo_start_r;
  logic       [          1:0]        grant_hold_r;
  tmc_cmd_e                          grant_cmd_r;
  logic                              grant_rank_r;
  logic                              maint_repeat;
  logic                              prev_act;

  assign prac_issue = issue_r;
  assign prev_act   = issue_r[1].cmd.valid && issue_r[1].cmd.cmd == CMD_ACT;

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      act_gate[r] = gate.act_block[r] ||
        (prev_act && issue_r[1].cmd.rank == RANK_W'(r) && gate.act_block_next[r]);
      rank_used_r[r] = (issue_r[0].cmd.valid && issue_r[0].cmd.rank == RANK_W'(r)) ||
        (issue_r[1].cmd.valid && issue_r[1].cmd.rank == RANK_W'(r));
      rank_maint_r[r] = issue_r[1].cmd.valid && issue_r[1].cmd.rank == RANK_W'(r) &&
        !(issue_r[1].cmd.cmd inside {CMD_ACT, CMD_PREPB});
      refab_hold[r] = abo_start[r] || abo_start_r[r];
    end
  end

  assign maint_repeat = grant_hold_r != '0 && req.req.cmd == grant_cmd_r &&
    req.req.rank == grant_rank_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_r      <= '0;
      abo_start_r  <= '0;
      grant_hold_r <= '0;
      grant_cmd_r  <= CMD_NOP;
      grant_rank_r <= 1'b0;
    end else begin
      issue_r     <= issue;
      abo_start_r <= abo_start[RANKS-1:0];
      if (maint_go && !maint_pre) begin
        grant_hold_r <= 2'd2;
        grant_cmd_r  <= req.req.cmd;
        grant_rank_r <= req.req.rank;
      end else if (grant_hold_r != '0) begin
        grant_hold_r <= grant_hold_r - 2'd1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      any_open[r]  = |open[r];
      pre_ready[r] = rank_wait[r];
      act_ready[r] = rank_wait[r];
      for (int b = 0; b < BANKS; b++) begin
        if (open[r][b] && pre_wait[r][b] > pre_ready[r]) pre_ready[r] = pre_wait[r][b];
        if (act_wait[r][b] > act_ready[r]) act_ready[r] = act_wait[r][b];
      end
      drain_now[r] = req.req.valid && req.req.drain && req.req.rank == RANK_W'(r);
    end

    // column slot
    col_wr = i_col_kind[0];
    col_auto = i_col_kind[1];
    col_ok = rst_n && i_col && open[i_col_rank][i_col_bank] &&
      W'(i_col_phase) >= col_wait[i_col_rank][i_col_bank] &&
      W'(i_col_phase) >= rank_wait[i_col_rank] &&
      !(col_wr ? gate.wr_block[i_col_rank] : gate.rd_block[i_col_rank]) &&
      !drain_now[i_col_rank] && !rank_maint_r[i_col_rank];

    // maintenance: PREab first while banks are open and the request drains
    maint_rank = req.req.rank;
    maint_pre = req.req.drain && any_open[maint_rank];
    maint_wait = maint_pre ? pre_ready[maint_rank] : act_ready[maint_rank];
    maint_legal = req.req.valid && !maint_repeat && !rank_used_r[maint_rank] &&
      (maint_pre || !any_open[maint_rank]) && maint_wait <= W'(7);
    maint_phase = maint_wait[2:0];
    maint_go = rst_n && maint_legal && !(col_ok && i_col_rank == maint_rank);

    // row slot
    if (i_row_pre) begin
      row_ok = open[i_row_rank][i_row_bank] &&
        W'(i_row_phase) >= pre_wait[i_row_rank][i_row_bank] &&
        W'(i_row_phase) >= rank_wait[i_row_rank];
    end else begin
      row_ok = !open[i_row_rank][i_row_bank] &&
        W'(i_row_phase) >= act_wait[i_row_rank][i_row_bank] &&
        W'(i_row_phase) >= rank_wait[i_row_rank] && !act_gate[i_row_rank] &&
        !(req.req.valid && req.req.rank == i_row_rank && (req.req.drain || req.req.block_act));
    end
    row_ok = rst_n && i_row && !maint_go && !rank_maint_r[i_row_rank] && row_ok;

    // Refresh stand-in. It yields to a PRAC request of the ABO class, as urgent refresh does.
    ref_ok = rst_n && i_ref && !(req.req.valid && req.pri > MPRI_URGENT) &&
      !any_open[i_ref_rank] && !maint_go && !row_ok && !refab_hold[i_ref_rank] &&
      !rank_used_r[i_ref_rank] &&
      W'(i_ref_phase) >= act_ready[i_ref_rank];

    issue = '0;
    if (col_ok) begin
      issue[0].cmd.valid = 1'b1;
      issue[0].cmd.phase = i_col_phase;
      issue[0].cmd.cmd   = col_wr ? (col_auto ? CMD_WRA : CMD_WR) : (col_auto ? CMD_RDA : CMD_RD);
      issue[0].cmd.rank  = i_col_rank;
      issue[0].cmd.bg    = BG_W'(i_col_bank);
    end
    if (maint_go) begin
      issue[1].cmd.valid = 1'b1;
      issue[1].cmd.phase = maint_phase;
      issue[1].cmd.cmd   = maint_pre ? CMD_PREAB : req.req.cmd;
      issue[1].cmd.rank  = maint_rank;
    end else if (row_ok) begin
      issue[1].cmd.valid = 1'b1;
      issue[1].cmd.phase = i_row_phase;
      issue[1].cmd.cmd   = i_row_pre ? CMD_PREPB : CMD_ACT;
      issue[1].cmd.rank  = i_row_rank;
      issue[1].cmd.bg    = BG_W'(i_row_bank);
    end else if (ref_ok) begin
      issue[1].cmd.valid = 1'b1;
      issue[1].cmd.phase = i_ref_phase;
      issue[1].cmd.cmd   = CMD_REFAB;
      issue[1].cmd.rank  = i_ref_rank;
    end
  end

  // timer update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open      <= '0;
      act_wait  <= '0;
      pre_wait  <= '0;
      col_wait  <= '0;
      rank_wait <= '0;
    end else begin
      for (int r = 0; r < RANKS; r++) begin
        rank_wait[r] <= less8(rank_wait[r]);
        for (int b = 0; b < BANKS; b++) begin
          act_wait[r][b] <= less8(act_wait[r][b]);
          pre_wait[r][b] <= less8(pre_wait[r][b]);
          col_wait[r][b] <= less8(col_wait[r][b]);
        end
      end

      if (col_ok) begin
        pre_wait[i_col_rank][i_col_bank] <= later(
          pre_wait[i_col_rank][i_col_bank], int'(i_col_phase), col_wr ? CWL + 8 + T_WR : T_RTP
        );
        if (col_auto) begin
          open[i_col_rank][i_col_bank] <= 1'b0;
          act_wait[i_col_rank][i_col_bank] <= later(
            act_wait[i_col_rank][i_col_bank],
            int'(i_col_phase),
            (col_wr ? CWL + 8 + T_WR : T_RTP) + T_RP
          );
        end
      end

      if (maint_go && maint_pre) begin
        open[maint_rank] <= '0;
        for (int b = 0; b < BANKS; b++) begin
          if (open[maint_rank][b]) begin
            act_wait[maint_rank][b] <= later(act_wait[maint_rank][b], int'(maint_phase), T_RP);
          end
        end
      end else if (maint_go) begin
        rank_wait[maint_rank] <= later(rank_wait[maint_rank], int'(maint_phase), T_RFM);
      end

      if (row_ok && i_row_pre) begin
        open[i_row_rank][i_row_bank] <= 1'b0;
        act_wait[i_row_rank][i_row_bank] <= later(
          act_wait[i_row_rank][i_row_bank], int'(i_row_phase), T_RP
        );
      end else if (row_ok) begin
        open[i_row_rank][i_row_bank] <= 1'b1;
        act_wait[i_row_rank][i_row_bank] <= later(
          act_wait[i_row_rank][i_row_bank], int'(i_row_phase), T_RC
        );
        pre_wait[i_row_rank][i_row_bank] <= later(
          pre_wait[i_row_rank][i_row_bank], int'(i_row_phase), T_RAS
        );
        col_wait[i_row_rank][i_row_bank] <= later(
          col_wait[i_row_rank][i_row_bank], int'(i_row_phase), T_RCD
        );
      end

      if (ref_ok) begin
        rank_wait[i_ref_rank] <= later(rank_wait[i_ref_rank], int'(i_ref_phase), T_RFC);
      end
    end
  end

  // Window reference from the Interface document, one per rank. i_alert is the registered pin
  // and the slots reach the pins a cycle later, so the cycle with the edge is R and its
  // commands already belong to the new window. A REFab or RFMab still busy at R moves the
  // deadline by what is left of it.
  //
  // Every Alert that is still waiting for its first RFMab is answered by the same next RFMab,
  // so the earliest of them sets the deadline: we keep its deadline, and a later Alert only
  // adds a later one. Each Alert takes the ACT limit and the RFM count of the cycle with its
  // edge, and a later write applies to later Alerts only. Every ACT from the window start on
  // counts for every waiting Alert, so one number holds the ACTs that all of them together may
  // still take: the smallest of their limits less their counts (slack). A new Alert opens its
  // window with its own limit as slack. An Alert that finds a sequence under way leaves that
  // sequence unfinished, so the rank stays closed to ACTs until the reloaded count of N RFMab
  // (its own N) has been served.
  logic alert_q;
  logic rise;

  assign rise = i_alert && !alert_q;

  always_ff @(posedge clk) begin
    if (!rst_n) alert_q <= 1'b0;
    else alert_q <= i_alert;
  end

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    logic [   2:0] need_r;
    logic [   1:0] acts_r;
    logic [   1:0] slack_r;
    logic [   1:0] lim_r;
    logic          first_r;
    logic          hold_r;
    logic [DW-1:0] deadline_r;
    logic [   2:0] need;
    logic [   1:0] acts;
    logic [   1:0] slack;
    logic [   1:0] lim;
    logic          first;
    logic          hold;
    logic [DW-1:0] deadline;
    logic [DW-1:0] new_deadline;
    logic          waiting;
    logic          act_now;
    logic          rfm_now;
    logic [   2:0] rfm_phase;

    assign act_now = issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT &&
      issue[1].cmd.rank == RANK_W'(r);
    assign rfm_now = issue[1].cmd.valid && issue[1].cmd.cmd == CMD_RFMAB &&
      issue[1].cmd.rank == RANK_W'(r);
    assign rfm_phase = issue[1].cmd.phase;
    assign waiting = need_r != '0 && !first_r;
    assign new_deadline = DW'(rank_wait[r]) + DW'(T_ABO);

    // state at the start of this cycle, with a window opened now
    always_comb begin
      need     = need_r;
      acts     = acts_r;
      slack    = slack_r;
      lim      = lim_r;
      first    = first_r;
      hold     = hold_r;
      deadline = deadline_r;
      if (rise) begin
        need  = count;
        first = 1'b0;
        hold  = need_r != '0 && (first_r || hold_r);
        if (!waiting) begin
          acts     = '0;
          slack    = limit;
          lim      = limit;
          deadline = new_deadline;
        end else begin
          if (limit < slack_r) slack = limit;
          if (limit < lim_r) lim = limit;
          if (new_deadline < deadline_r) deadline = new_deadline;
        end
      end
    end

    // only the served count ends a sequence and its hold
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_r     <= '0;
        acts_r     <= '0;
        slack_r    <= '0;
        lim_r      <= '0;
        first_r    <= 1'b0;
        hold_r     <= 1'b0;
        deadline_r <= '0;
      end else begin
        need_r  <= need;
        acts_r  <= acts;
        slack_r <= slack;
        lim_r   <= lim;
        first_r <= first;
        hold_r  <= hold;
        if (need != '0) begin
          if (act_now && !first && acts != 2'd3) acts_r <= acts + 2'd1;
          if (act_now && !first && slack != 2'd0) slack_r <= slack - 2'd1;
          if (rfm_now) begin
            need_r  <= need - 3'd1;
            first_r <= 1'b1;
            if (need == 3'd1) begin
              first_r <= 1'b0;
              hold_r  <= 1'b0;
            end
          end
          deadline_r <= deadline > DW'(8) ? deadline - DW'(8) : '0;
        end
      end
    end

    // the window as seen from the issued commands
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_act_limit : assert (!(need != '0 && !first && act_now && slack == '0));
        a_no_act_in_sequence : assert (!(need != '0 && (first || hold) && act_now));
        a_first_rfm_deadline :
        assert (!(need != '0 && !first && (rfm_now ? DW'(rfm_phase) > deadline :
                                                     deadline < DW'(8))));
        a_obligation_shown : assert (!(need != '0 && !obligation[r]));
        a_gate_at_limit : assert (!(need != '0 && !first && slack == '0 && !act_gate[r]));
      end
    end

`ifdef LEMMAS
    // Strengthening invariants, for the unbounded proof only. The manager sees the slots a
    // cycle late, so its window state equals the reference of the previous cycle.
    logic [2:0] need_d;
    logic [1:0] acts_d;
    logic [1:0] lim_d;
    logic       first_d;
    logic       hold_d;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_d  <= '0;
        acts_d  <= '0;
        lim_d   <= '0;
        first_d <= 1'b0;
        hold_d  <= 1'b0;
      end else begin
        need_d  <= need_r;
        acts_d  <= acts_r;
        lim_d   <= lim_r;
        first_d <= first_r;
        hold_d  <= hold_r;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_same_need : assert (need_d == u_prac.g_abo[r].u_abo.need_r);
        a_same_acts : assert (need_d == '0 || first_d || acts_d == u_prac.g_abo[r].u_abo.acts_r);
        // the manager checks the earliest count against the smallest limit, which is never
        // more than the reference allows
        a_same_limit : assert (need_d == '0 || first_d || lim_d == u_prac.g_abo[r].u_abo.limit_r);
        a_slack_bound :
        assert (need_r == '0 || first_r || {1'b0, slack_r} + {1'b0, acts_r} >= {1'b0, lim_r});
        a_same_first : assert (first_d == u_prac.g_abo[r].u_abo.first_r);
        a_same_hold : assert (hold_d == u_prac.g_abo[r].u_abo.hold_r);
      end
    end
`endif

`ifdef COVER
    // cases the proof must reach
    logic ref_busy_r;
    logic late_window_r;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ref_busy_r    <= 1'b0;
        late_window_r <= 1'b0;
      end else begin
        if (ref_ok && i_ref_rank == r) ref_busy_r <= 1'b1;
        else if (rfm_now) ref_busy_r <= 1'b0;
        if (rise) late_window_r <= rank_wait[r] != '0 && ref_busy_r;
        else if (rfm_now) late_window_r <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        c_window_after_refab : cover (late_window_r && !rise && need != '0 && !first && rfm_now);
        c_alert_in_sequence : cover (rise && need_r != '0 && first_r);
        c_alert_before_first : cover (rise && waiting && acts_r != '0);
        c_alert_in_hold : cover (rise && waiting && hold_r);
        c_reload_served : cover (hold && rfm_now && need == 3'd1);
        c_three_acts : cover (need != '0 && !first && acts == 2'd3);
        c_limit_zero : cover (lim == 2'd0 && need != '0 && !first && rfm_now);
        // PRAC_CTRL written inside a window: an ACT while the field is below the window's
        // count, a first RFMab of a window opened at limit 0 with the field at 3, and a second
        // Alert whose own limit the kept count already reaches
        c_act_over_field : cover (need != '0 && !first && act_now && limit < acts);
        c_raised_field : cover (lim == 2'd0 && limit == 2'd3 && need != '0 && !first && rfm_now);
        c_reload_at_limit : cover (rise && waiting && limit != 2'd0 && limit <= acts_r);
      end
    end
`endif
  end

endmodule
