// Refresh engine of one subchannel
//
// Each rank counts tREFI ticks into a refresh debt, and every REF seen on the slots pays it back,
// whatever its source. The debt sets the class of the rank's REF request (opportunistic, normal
// or urgent), and one rank's request is registered per cycle. tmc_maint_arb in the subchannel
// then sets it against the PRAC manager's request by class, so the issue stage sees a single
// maintenance request. A hold (DRAM reset, or the sequencer parked before a cold start)
// restarts every rank as if refresh had just been enabled.
module tmc_refresh
  import tmc_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // only the rank and bank counts, a few timings and two PRAC bits are used here
  input  tmc_cfg_t                            i_cfg,
  input  tmc_timing_t                         i_tim,
  input  tmc_ref_cfg_t                        i_ref_cfg,
  input  tmc_prac_cfg_t                       i_prac_cfg,
  input  logic                                i_temp_high,
  input  logic                                i_hold,
  input  tmc_issue_t     [NUM_SLOTS-1:0]      i_issue,
  // verilator lint_on UNUSEDSIGNAL
  input  tmc_pwr_e       [MAX_RANKS-1:0]      i_pwr,
  input  logic           [MAX_RANKS-1:0]      i_rank_pending,
  output tmc_maint_src_t                      o_ref_req,
  output logic           [MAX_RANKS-1:0]      o_act_block,
  output logic           [MAX_RANKS-1:0]      o_wake,
  output logic           [MAX_RANKS-1:0][4:0] o_debt,
  output logic           [MAX_RANKS-1:0]      o_tick_near,
  output logic           [MAX_RANKS-1:0]      o_floor,
  output logic                                o_refsb_fallback
);

  localparam int DEBT_W = 5;
  localparam int LIMIT_MAX = 8;
  localparam int ACC_W = REFI_W + 1;
  localparam int DRAIN_W = TIM_W + 3;
  localparam int NUM_BAS = 1 << BA_W;
  localparam int SLOT_ROW = 1;
  // The power sequencer decides a PDE three cycles before it is on the slots, and the flag is
  // registered, so it looks five steps of the hot rate ahead of the phase.
  localparam int NEAR_CK = 5 * 2 * NUM_PHASES;

  typedef logic signed [DEBT_W-1:0] debt_t;

  // settings
  logic                                        enable;
  logic                                        active;
  logic                                        ts_mode;
  logic           [MAX_RANKS-1:0]              rank_on;
  logic           [  NUM_BAS-1:0]              ba_unused;
  debt_t                                       limit_hi;
  debt_t                                       limit_lo;
  logic                                        same_bank;

  // PRAC fit of same-bank refresh
  logic           [  DRAIN_W-1:0]              ras_rp_r;
  logic           [  DRAIN_W-1:0]              wr_rp_r;
  logic           [  DRAIN_W-1:0]              drain_r;
  logic signed    [    DRAIN_W:0]              room_r;
  logic signed    [    DRAIN_W:0]              room_late_r;
  logic                                        refsb_fits_r;

  // per rank state
  logic           [MAX_RANKS-1:0][  ACC_W-1:0] acc_r;
  logic           [MAX_RANKS-1:0][  ACC_W-1:0] acc_nxt;
  debt_t          [MAX_RANKS-1:0]              debt_r;
  debt_t          [MAX_RANKS-1:0]              debt_nxt;
  logic           [MAX_RANKS-1:0][NUM_BAS-1:0] round_r;
  logic           [MAX_RANKS-1:0][NUM_BAS-1:0] round_nxt;
  logic           [MAX_RANKS-1:0]              act_block_r;
  logic           [MAX_RANKS-1:0]              act_block_nxt;
  logic           [MAX_RANKS-1:0]              wake_r;
  logic           [MAX_RANKS-1:0]              wake_nxt;
  logic           [MAX_RANKS-1:0]              near_r;
  logic           [MAX_RANKS-1:0]              near_nxt;

  // per rank events of this cycle
  logic           [MAX_RANKS-1:0]              running;
  logic           [MAX_RANKS-1:0]              tick;
  logic           [MAX_RANKS-1:0]              refab_seen;
  logic           [MAX_RANKS-1:0]              refsb_seen;
  logic           [MAX_RANKS-1:0]              round_done;
  logic           [MAX_RANKS-1:0]              ref_done;
  logic           [MAX_RANKS-1:0]              touched;
  logic           [MAX_RANKS-1:0][   BA_W-1:0] next_ba;
  tmc_mpri_e      [MAX_RANKS-1:0]              rank_class;

  // registered refresh request
  tmc_maint_src_t                              ref_req_r;
  tmc_maint_src_t                              ref_req_nxt;
  logic           [   RANK_W-1:0]              rr_r;
  logic           [   RANK_W-1:0]              rr_nxt;

  logic                                        row_valid;
  tmc_cmd_e                                    row_cmd;
  logic           [   RANK_W-1:0]              row_rank;
  logic           [     BA_W-1:0]              row_ba;

  assign row_valid = i_issue[SLOT_ROW].cmd.valid;
  assign row_cmd   = i_issue[SLOT_ROW].cmd.cmd;
  assign row_rank  = i_issue[SLOT_ROW].cmd.rank;
  assign row_ba    = i_issue[SLOT_ROW].cmd.ba;

  // settings
  always_comb begin
    enable = i_ref_cfg.enable;
    active = enable && !i_hold;
    ts_mode = i_prac_cfg.ts_en;
    same_bank = i_ref_cfg.same_bank && !o_refsb_fallback;
    limit_hi  = i_ref_cfg.postpone_max == '0 ? debt_t'(1) :
      i_ref_cfg.postpone_max > 4'(LIMIT_MAX) ? debt_t'(LIMIT_MAX) :
      debt_t'({1'b0, i_ref_cfg.postpone_max});
    limit_lo = -debt_t'({1'b0, ref_pullin_limit(i_ref_cfg.pullin_max)});
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_on[r] = (r == 0) || i_cfg.two_ranks;
    end
    for (int a = 0; a < NUM_BAS; a++) begin
      ba_unused[a] = !i_cfg.banks32 && a >= NUM_BAS / 2;
    end
  end

  // Same-bank refresh with PRAC needs tRFCsb plus the longer drain inside tABO, because an
  // Alert during tRFCsb does not move the window. Three stages keep each add short, every
  // timing takes the same three cycles, and the reset value reads as no fit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ras_rp_r     <= '1;
      wr_rp_r      <= '1;
      room_r       <= '0;
      drain_r      <= '1;
      room_late_r  <= '0;
      refsb_fits_r <= 1'b0;
    end else begin
      ras_rp_r <= DRAIN_W'(i_tim.t_ras) + DRAIN_W'(i_tim.t_rp);
      wr_rp_r      <= DRAIN_W'(i_tim.cwl) + DRAIN_W'(NUM_PHASES) + DRAIN_W'(i_tim.t_wr) +
        DRAIN_W'(i_tim.t_rp);
      room_r <= $signed((DRAIN_W + 1)'(i_tim.t_abo)) - $signed((DRAIN_W + 1)'(i_tim.t_rfcsb));
      drain_r <= ras_rp_r > wr_rp_r ? ras_rp_r : wr_rp_r;
      room_late_r <= room_r;
      refsb_fits_r <= room_late_r >= $signed({1'b0, drain_r});
    end
  end

  assign o_refsb_fallback = i_ref_cfg.same_bank && i_prac_cfg.prac_en && !refsb_fits_r;

  // commands on the row slot
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic here;
      here          = row_valid && row_rank == RANK_W'(r);
      refab_seen[r] = here && row_cmd == CMD_REFAB;
      refsb_seen[r] = here && row_cmd == CMD_REFSB;
      touched[r]    = here && row_cmd inside {CMD_REFAB, CMD_REFSB, CMD_SRE, CMD_PDE};
    end
  end

  // tREFI ticks, at twice the rate while hot
  always_comb begin
    logic [ACC_W-1:0] step;
    step = i_temp_high ? ACC_W'(2 * NUM_PHASES) : ACC_W'(NUM_PHASES);
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic [ACC_W-1:0] sum;
      logic [  ACC_W:0] over;
      running[r] = active && rank_on[r] && i_pwr[r] != PWR_SR;
      sum        = acc_r[r] + step;
      over       = {1'b0, sum} - {2'b0, i_tim.t_refi};
      tick[r]    = running[r] && !over[ACC_W];
      // The second rank starts half a tREFI later, so the two ranks do not fall due together.
      if (!active || !rank_on[r]) begin
        acc_nxt[r] = r[0] ? ACC_W'(i_tim.t_refi >> 1) : '0;
      end else if (!running[r]) begin
        acc_nxt[r] = '0;
      end else if (tick[r]) begin
        acc_nxt[r] = over[ACC_W-1:0];
      end else begin
        acc_nxt[r] = sum;
      end
    end
  end

  // tick within the next four cycles, from the phase the rank counts on in the next cycle
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic [ACC_W-1:0] base;
      logic [  ACC_W:0] ahead;
      base        = (!active || !rank_on[r]) ? (r[0] ? ACC_W'(i_tim.t_refi >> 1) : '0) : acc_r[r];
      ahead       = {1'b0, base} + (ACC_W + 1)'(NEAR_CK);
      near_nxt[r] = ahead >= {2'b0, i_tim.t_refi};
    end
  end

  // same-bank rounds and debt
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic  [NUM_BAS-1:0] round_set;
      debt_t               sum;
      round_set = round_r[r];
      if (refsb_seen[r]) begin
        round_set[row_ba] = 1'b1;
      end
      round_done[r] = refsb_seen[r] && &(round_set | ba_unused);
      ref_done[r]   = refab_seen[r] || round_done[r];
      round_nxt[r]  = !active || round_done[r] ? '0 : round_set;

      // The upper clamp holds a lost tick and the lower one a surplus REF from another unit.
      // No tick is lost while every urgent REF issues within a tREFI (a_no_lost_tick).
      sum           = debt_r[r] + debt_t'(tick[r]) - debt_t'(ref_done[r]);
      if (!active || !rank_on[r]) begin
        debt_nxt[r] = '0;
      end else if (sum > limit_hi) begin
        debt_nxt[r] = limit_hi;
      end else if (sum < limit_lo) begin
        debt_nxt[r] = limit_lo;
      end else begin
        debt_nxt[r] = sum;
      end

      next_ba[r] = '0;
      for (int a = NUM_BAS - 1; a >= 0; a--) begin
        if (!round_r[r][a]) begin
          next_ba[r] = BA_W'(a);
        end
      end

      act_block_nxt[r] = active && !ts_mode && debt_nxt[r] >= limit_hi;
      wake_nxt[r]      = active && !ts_mode && rank_on[r] && i_pwr[r] == PWR_PD && debt_nxt[r] > 0;
    end
  end

  // class of each rank's REF
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic allowed;
      allowed = active && !ts_mode && rank_on[r] && i_pwr[r] == PWR_AWAKE && !touched[r] &&
        debt_r[r] > limit_lo;
      if (!allowed) begin
        rank_class[r] = MPRI_NONE;
      end else if (debt_r[r] >= limit_hi) begin
        rank_class[r] = MPRI_URGENT;
      end else if (debt_r[r] > 0) begin
        rank_class[r] = MPRI_NORMAL;
      end else if (!i_rank_pending[r]) begin
        rank_class[r] = MPRI_OPP;
      end else begin
        rank_class[r] = MPRI_NONE;
      end
    end
  end

  // pick one rank, round robin within a class
  always_comb begin
    logic      [RANK_W-1:0] pick;
    tmc_mpri_e              best;
    pick = rr_r;
    best = MPRI_NONE;
    for (int k = 0; k < MAX_RANKS; k++) begin
      logic [RANK_W-1:0] r;
      r = rr_r + RANK_W'(k);
      if (rank_class[r] > best) begin
        best = rank_class[r];
        pick = r;
      end
    end

    ref_req_nxt               = '0;
    ref_req_nxt.pri           = best;
    ref_req_nxt.req.valid     = best != MPRI_NONE;
    // An urgent rank takes no ACT until it is refreshed, so it gets one REFab rather than the
    // rest of a same-bank round.
    ref_req_nxt.req.cmd       = same_bank && best != MPRI_URGENT ? CMD_REFSB : CMD_REFAB;
    ref_req_nxt.req.rank      = pick;
    ref_req_nxt.req.ba        = same_bank && best != MPRI_URGENT ? next_ba[pick] : '0;
    ref_req_nxt.req.drain     = 1'b1;
    ref_req_nxt.req.block_act = best == MPRI_URGENT;
    if (!ref_req_nxt.req.valid) begin
      ref_req_nxt.req.cmd   = CMD_NOP;
      ref_req_nxt.req.rank  = '0;
      ref_req_nxt.req.ba    = '0;
      ref_req_nxt.req.drain = 1'b0;
    end

    rr_nxt = rr_r;
    if (row_valid && row_cmd inside {CMD_REFAB, CMD_REFSB}) begin
      rr_nxt = row_rank + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_r       <= '0;
      debt_r      <= '0;
      round_r     <= '0;
      act_block_r <= '0;
      wake_r      <= '0;
      near_r      <= '0;
      ref_req_r   <= '0;
      rr_r        <= '0;
    end else begin
      acc_r       <= acc_nxt;
      debt_r      <= debt_nxt;
      round_r     <= round_nxt;
      act_block_r <= act_block_nxt;
      wake_r      <= wake_nxt;
      near_r      <= near_nxt;
      ref_req_r   <= ref_req_nxt;
      rr_r        <= rr_nxt;
    end
  end

  assign o_ref_req   = ref_req_r;
  assign o_act_block = act_block_r;
  assign o_wake      = wake_r;
  assign o_tick_near = near_r;

  // ranks at the pull-in limit, for the REFab gate of the sequencer
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_debt[r]  = debt_r[r];
      o_floor[r] = enable && debt_r[r] <= limit_lo;
    end
  end

`ifndef SYNTHESIS
  // Limits and mode as of the previous cycle, so a register write is not taken for a fault
  tmc_ref_cfg_t cfg_prev_r;
  logic         ts_prev_r;
  logic         limits_stable;

  always_ff @(posedge clk) begin
    cfg_prev_r <= i_ref_cfg;
    ts_prev_r  <= ts_mode;
  end

  assign limits_stable = cfg_prev_r == i_ref_cfg && ts_prev_r == ts_mode;

  logic [MAX_RANKS-1:0] debt_in_range;
  logic [MAX_RANKS-1:0] tick_lost;
  logic [MAX_RANKS-1:0] own_ref_at_floor;
  logic [MAX_RANKS-1:0] ref_past_floor;
  logic [MAX_RANKS-1:0] ref_to_sleeper;
  logic [MAX_RANKS-1:0] act_while_blocked;
  logic [MAX_RANKS-1:0] block_wrong;
  logic [MAX_RANKS-1:0] act_block_d;

  // an ACT we see issued in the previous cycle, against that cycle's block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_block_d <= '0;
    end else begin
      act_block_d <= act_block_r;
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      debt_in_range[r] = debt_r[r] <= limit_hi && debt_r[r] >= limit_lo;
      tick_lost[r] = tick[r] && !ref_done[r] && debt_r[r] >= limit_hi && !ts_mode;
      own_ref_at_floor[r] = ref_req_r.req.valid && ref_req_r.req.rank == RANK_W'(r) &&
        debt_r[r] <= limit_lo;
      ref_past_floor[r] = enable && rank_on[r] && !ts_mode && ref_done[r] && !tick[r] &&
        debt_r[r] <= limit_lo;
      ref_to_sleeper[r] = (refab_seen[r] || refsb_seen[r]) && i_pwr[r] != PWR_AWAKE;
      act_while_blocked[r] = row_valid && row_cmd == CMD_ACT &&
        row_rank == RANK_W'(r) && act_block_d[r];
      block_wrong[r] = act_block_r[r] != (enable && !ts_mode && debt_r[r] >= limit_hi);
    end
  end

  a_debt_in_range :
  assert property (@(posedge clk) !rst_n || !limits_stable || &debt_in_range)
  else $error("refresh debt outside [-pullin_max, postpone_max]");

  a_no_lost_tick :
  assert property (@(posedge clk) !rst_n || !limits_stable || !(|tick_lost))
  else $error("tREFI tick while the debt is at the postponement limit");

  a_own_ref_above_floor :
  assert property (@(posedge clk) !rst_n || !limits_stable || !(|own_ref_at_floor))
  else $error("REF requested at the pull-in limit");

  // Only the fixed schedule of timing-safe mode may refresh past the pull-in limit.
  a_no_ref_past_floor :
  assert property (@(posedge clk) !rst_n || !limits_stable || !(|ref_past_floor))
  else $error("REF past the pull-in limit");

  a_no_ref_to_sleeper :
  assert property (@(posedge clk) !rst_n || !(|ref_to_sleeper))
  else $error("REF to a rank in power-down or self-refresh");

  a_no_act_while_urgent :
  assert property (@(posedge clk) !rst_n || !(|act_while_blocked))
  else $error("ACT to a rank whose refresh is urgent");

  a_block_iff_urgent :
  assert property (@(posedge clk) !rst_n || !limits_stable || !(|block_wrong))
  else $error("ACT block disagrees with the debt");

  // a held cycle leaves start values and no request, block or wake in the next one
  logic hold_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_d <= 1'b0;
    end else begin
      hold_d <= i_hold;
    end
  end

  a_idle_after_hold :
  assert property (@(posedge clk) !rst_n || !hold_d || (!ref_req_r.req.valid &&
    act_block_r == '0 && wake_r == '0 && debt_r == '0 && round_r == '0))
  else $error("refresh request, gate or debt in the cycle after a hold");

  a_refi_range :
  assert property (@(posedge clk) !rst_n || !enable || i_tim.t_refi >= REFI_W'(64))
  else $error("tREFI below 64 CK with refresh enabled");
`endif

endmodule
