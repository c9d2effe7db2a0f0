// Environment of the refresh debt proof around one tmc_refresh. Its rules are listed in
// refresh_debt.sby, and the properties are the assertions of tmc_refresh.
module refresh_debt_env
  import tmc_pkg::*;
#(
  parameter int ISSUE_BOUND        = 2,
  parameter int ABO_BURST          = 2,
  parameter int ABO_GAP            = 3,
  parameter int PWR_HOLD           = 4,
  parameter int WAKE_BOUND         = 2,
  parameter int REFI_MIN           = 320,
  parameter int REFI_MAX           = 65535,
  parameter int POSTPONE_FIELD_MAX = 15,
  parameter int PULLIN_FIELD_MAX   = 15,
  parameter int URGENT_MAX         = 18
) (
  input logic                           clk,
  // settings, taken in the reset cycle
  input tmc_ref_cfg_t                   i_ref_cfg,
  input logic                           i_prac_en,
  input logic                           i_two_ranks,
  input logic                           i_banks32,
  input logic           [   REFI_W-1:0] i_refi,
  input logic           [    TIM_W-1:0] i_rfcsb,
  input logic           [    TIM_W-1:0] i_abo,
  input logic           [          3:0] i_pd_idle,
  // choices of every cycle
  input logic                           i_temp_high,
  input logic           [MAX_RANKS-1:0] i_rank_pending,
  input logic           [MAX_RANKS-1:0] i_quiet,
  input tmc_maint_src_t                 i_prac_req,
  input logic                           i_take,
  input logic                           i_foreign,
  input logic           [   RANK_W-1:0] i_foreign_rank,
  input logic                           i_pwr_change,
  input logic           [   RANK_W-1:0] i_pwr_rank,
  input logic                           i_pwr_to_sr
);

  localparam int SLOT_ROW = 1;
  localparam int AGE_W = 4;

  logic                                      started_r = 1'b0;
  logic                                      rst_n;
  logic                                      two_ranks_r;
  logic                                      banks32_r;
  logic                                      prac_en_r;
  logic           [   REFI_W-1:0]            refi_r;
  logic           [    TIM_W-1:0]            rfcsb_r;
  logic           [    TIM_W-1:0]            abo_r;
  tmc_ref_cfg_t                              ref_cfg_r;
  tmc_cfg_t                                  cfg;
  tmc_timing_t                               tim;
  tmc_prac_cfg_t                             prac_cfg;
  tmc_issue_t     [NUM_SLOTS-1:0]            issue;
  tmc_pwr_e       [MAX_RANKS-1:0]            pwr_r;
  tmc_maint_src_t                            ref_req;
  tmc_maint_req_t                            maint;
  tmc_maint_req_t                            maint_prev_r;
  logic           [MAX_RANKS-1:0]            act_block;
  logic           [MAX_RANKS-1:0]            wake;
  logic           [MAX_RANKS-1:0][      4:0] debt;
  logic                                      refsb_fallback;
  logic           [MAX_RANKS-1:0]            floor;
  logic                                      take;
  logic           [    AGE_W-1:0]            age_r;
  logic           [    AGE_W-1:0]            abo_run_r;
  logic           [    AGE_W-1:0]            abo_gap_r;
  logic           [MAX_RANKS-1:0][AGE_W-1:0] hold_r;
  logic           [MAX_RANKS-1:0][AGE_W-1:0] wake_age_r;
  logic                                      abo_now;
  logic                                      take_due;
  logic                                      pdx_now;
  logic           [MAX_RANKS-1:0]            wake_due;
  logic                                      pwr_ok;
  tmc_cmd_e                                  pwr_cmd;
  tmc_issue_t     [NUM_SLOTS-1:0]            issue_r;
  tmc_pwr_e       [MAX_RANKS-1:0]            pwr_seen_r;
  logic           [MAX_RANKS-1:0]            rank_used_r;
  logic           [          1:0]            grant_hold_r;
  tmc_maint_req_t                            grant_r;
  logic                                      maint_repeat;
  logic                                      offered;
  logic                                      take_legal;
  logic                                      foreign_floor;
  logic signed    [          4:0]            pullin_floor;
  logic           [          3:0]            pd_idle_r;
  logic           [MAX_RANKS-1:0]            debt_due;
  logic           [MAX_RANKS-1:0]            tick_near;
  tmc_pwr_e       [MAX_RANKS-1:0]            seq_pwr;
  tmc_maint_req_t                            seq_req;
  tmc_maint_req_t                            seq_req_r;
  logic                                      pde_asked;

  always_ff @(posedge clk) started_r <= 1'b1;
  assign rst_n = started_r;

  // Settings held from the reset cycle. Only the free ones are registers, so no other field
  // can hold a stray value in an induction step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_ranks_r <= i_two_ranks;
      banks32_r   <= i_banks32;
      prac_en_r   <= i_prac_en;
      refi_r      <= i_refi;
      rfcsb_r     <= i_rfcsb;
      abo_r       <= i_abo;
      ref_cfg_r   <= i_ref_cfg;
      pd_idle_r   <= i_pd_idle;
    end
  end

  always_comb begin
    cfg              = '0;
    cfg.two_ranks    = two_ranks_r;
    cfg.banks32      = banks32_r;
    tim              = '0;
    tim.t_refi       = refi_r;
    tim.t_rfcsb      = rfcsb_r;
    tim.t_abo        = abo_r;
    tim.t_ras        = TIM_W'(61);
    tim.t_rp         = TIM_W'(137);
    tim.cwl          = TIM_W'(60);
    tim.t_wr         = TIM_W'(114);
    prac_cfg         = '0;
    prac_cfg.prac_en = prac_en_r;
  end

  // The bounded run narrows these ranges to keep its time.
  always_comb begin
    assume (int'(refi_r) >= REFI_MIN && int'(refi_r) <= REFI_MAX);
    assume (int'(ref_cfg_r.postpone_max) <= POSTPONE_FIELD_MAX);
    assume (int'(ref_cfg_r.pullin_max) <= PULLIN_FIELD_MAX);
  end

  // PRAC side: RFMab of its three classes, Alert obligations in bounded bursts
  assign abo_now = i_prac_req.req.valid && i_prac_req.pri > MPRI_URGENT;

  always_comb begin
    assume (!i_prac_req.req.valid || (i_prac_req.req.cmd == CMD_RFMAB &&
      i_prac_req.pri inside {MPRI_RAA, MPRI_CADENCE, MPRI_ABO}));
    assume (!abo_now || (abo_run_r < AGE_W'(ABO_BURST) && abo_gap_r == '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abo_run_r <= '0;
      abo_gap_r <= '0;
    end else if (abo_now) begin
      abo_run_r <= abo_run_r + 1'b1;
      abo_gap_r <= '0;
    end else begin
      abo_run_r <= '0;
      abo_gap_r <= abo_run_r != '0 ? AGE_W'(ABO_GAP) : abo_gap_r != '0 ? abo_gap_r - 1'b1 : '0;
    end
  end

  // Issue stage model. The engine takes the slots and the power state from registers, so it
  // sees each command a cycle after it issues. The issue stage does not grant the same request
  // to the same rank again for two cycles, and holds a maintenance command or a power change
  // for a cycle after any command to its rank. A rank that has just gone to sleep takes no
  // request, because the timing engine closes it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_r      <= '0;
      pwr_seen_r   <= {MAX_RANKS{PWR_AWAKE}};
      grant_hold_r <= '0;
      grant_r      <= '0;
    end else begin
      issue_r    <= issue;
      pwr_seen_r <= pwr_r;
      if (take) begin
        grant_hold_r <= 2'd2;
        grant_r      <= maint;
      end else if (grant_hold_r != '0) begin
        grant_hold_r <= grant_hold_r - 2'd1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_used_r[r] = issue_r[SLOT_ROW].cmd.valid && issue_r[SLOT_ROW].cmd.rank == RANK_W'(r);
    end
  end

  assign maint_repeat = grant_hold_r != '0 && maint.cmd == grant_r.cmd &&
    maint.rank == grant_r.rank;
  assign offered = maint.valid && !maint_repeat;
  assign take_legal = !rank_used_r[maint.rank] && pwr_r[maint.rank] == PWR_AWAKE;

  // issue stage: a request offered unchanged is taken by its ISSUE_BOUND-th cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_r        <= '0;
      maint_prev_r <= '0;
    end else begin
      maint_prev_r <= maint;
      age_r        <= offered && !take ? (maint == maint_prev_r ? age_r + 1'b1 : AGE_W'(1)) : '0;
    end
  end

  assign take     = offered && take_legal && i_take;

  // A due PDX goes first and the request waits one more cycle.
  assign take_due = offered && maint == maint_prev_r && age_r >= AGE_W'(ISSUE_BOUND - 1);

  always_comb begin
    assume (!take_due || take || !take_legal || (pdx_now && wake_due[i_pwr_rank]));
  end

  // power changes, each rank held PWR_HOLD cycles in a state
  always_comb begin
    pwr_cmd = CMD_NOP;
    if (pwr_r[i_pwr_rank] == PWR_AWAKE) begin
      pwr_cmd = i_pwr_to_sr ? CMD_SRE : CMD_PDE;
    end else if (pwr_r[i_pwr_rank] == PWR_PD) begin
      pwr_cmd = CMD_PDX;
    end else begin
      pwr_cmd = CMD_SRX;
    end
    pwr_ok = i_pwr_change && !take && (hold_r[i_pwr_rank] == '0 || pwr_cmd == CMD_PDX) &&
      (i_pwr_rank == '0 || cfg.two_ranks) && !rank_used_r[i_pwr_rank] &&
      (pwr_cmd != CMD_PDE || pde_asked);
    pdx_now = pwr_ok && pwr_cmd == CMD_PDX;
  end

  // Power-down entry comes from the power unit of the sequencer, fed as in the subchannel. Its
  // request is registered once more on the way to the issue stage, which may take it in the
  // cycle it is shown. Obligations, self-refresh requests and the timing-safe window are left
  // out, because each of them only holds a PDE back.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      debt_due[r] = $signed(debt[r]) > 0 || (debt[r] == '0 && tick_near[r]);
    end
  end

  tmc_init_seq_power u_power (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_two_ranks   (two_ranks_r),
    .i_enable      (1'b1),
    .i_drain       (1'b0),
    .i_pd_en       (1'b1),
    .i_pd_idle     ({12'b0, pd_idle_r}),
    .i_sr_req      ('0),
    .i_issue       (issue_r),
    .i_wake        (wake),
    .i_rank_pending(i_rank_pending),
    .i_obligation  ('0),
    .i_quiet       (i_quiet),
    .i_debt_due    (debt_due),
    .i_ts_window   (1'b0),
    .i_srx_allowed (1'b1),
    .o_pwr         (seq_pwr),
    .o_req         (seq_req)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) seq_req_r <= '0;
    else seq_req_r <= seq_req;
  end

  assign pde_asked = seq_req_r.valid && seq_req_r.cmd == CMD_PDE && seq_req_r.rank == i_pwr_rank;

  // Another unit's REFab passes the subchannel's gate, which holds it while the debt is at the
  // pull-in limit.
  assign pullin_floor = -$signed({1'b0, ref_pullin_limit(ref_cfg_r.pullin_max)});
  assign foreign_floor = ref_cfg_r.enable && $signed(debt[i_foreign_rank]) <= pullin_floor;

  always_comb begin
    issue = '0;
    if (take) begin
      issue[SLOT_ROW].cmd.valid = 1'b1;
      issue[SLOT_ROW].cmd.cmd   = maint.cmd;
      issue[SLOT_ROW].cmd.rank  = maint.rank;
      issue[SLOT_ROW].cmd.ba    = maint.ba;
    end else if (pwr_ok) begin
      issue[SLOT_ROW].cmd.valid = 1'b1;
      issue[SLOT_ROW].cmd.cmd   = pwr_cmd;
      issue[SLOT_ROW].cmd.rank  = i_pwr_rank;
    end else if (i_foreign && pwr_r[i_foreign_rank] == PWR_AWAKE &&
                 (i_foreign_rank == '0 || cfg.two_ranks) && !rank_used_r[i_foreign_rank] &&
                 !foreign_floor) begin
      issue[SLOT_ROW].cmd.valid = 1'b1;
      issue[SLOT_ROW].cmd.cmd   = CMD_REFAB;
      issue[SLOT_ROW].cmd.rank  = i_foreign_rank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_r      <= {MAX_RANKS{PWR_AWAKE}};
      hold_r     <= '0;
      wake_age_r <= '0;
    end else begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (pwr_ok && !take && i_pwr_rank == RANK_W'(r)) begin
          pwr_r[r]  <= pwr_cmd == CMD_SRE ? PWR_SR : pwr_cmd == CMD_PDE ? PWR_PD : PWR_AWAKE;
          hold_r[r] <= AGE_W'(PWR_HOLD);
        end else if (hold_r[r] != '0) begin
          hold_r[r] <= hold_r[r] - 1'b1;
        end
        wake_age_r[r] <= wake[r] && pwr_r[r] == PWR_PD ? wake_age_r[r] + 1'b1 : '0;
      end
    end
  end

  // A rank asking to wake gets its PDX in time, whatever the hold. Two ranks due together are
  // served one per cycle.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      wake_due[r] = wake[r] && pwr_r[r] == PWR_PD && wake_age_r[r] >= AGE_W'(WAKE_BOUND - 1);
    end
    assume (!(|wake_due) || (pdx_now && wake_due[i_pwr_rank]));
  end

  tmc_refresh dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (cfg),
    .i_tim           (tim),
    .i_ref_cfg       (ref_cfg_r),
    .i_prac_cfg      (prac_cfg),
    .i_temp_high     (i_temp_high),
    .i_hold          (1'b0),
    .i_issue         (issue_r),
    .i_pwr           (pwr_seen_r),
    .i_rank_pending  (i_rank_pending),
    .o_ref_req       (ref_req),
    .o_act_block     (act_block),
    .o_wake          (wake),
    .o_debt          (debt),
    .o_tick_near     (tick_near),
    .o_floor         (floor),
    .o_refsb_fallback(refsb_fallback)
  );

  // maintenance arbiter of the subchannel
  tmc_maint_arb u_maint_arb (
    .i_prac_req(i_prac_req),
    .i_ref_req (ref_req),
    .o_maint   (maint)
  );

  // Strengthening invariants. An urgent rank that keeps running is refreshed within URGENT_MAX
  // cycles, and its tREFI phase has grown by at most 16 CK a cycle since its debt reached the
  // limit, so it cannot tick again before its REF as long as tREFI > 16 * URGENT_MAX + 31.
  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank
    logic [4:0] urgent_age_r;

    always_ff @(posedge clk) begin
      if (!rst_n || dut.debt_nxt[r] != dut.limit_hi || dut.tick[r] || !dut.running[r]) begin
        urgent_age_r <= '0;
      end else begin
        urgent_age_r <= urgent_age_r + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_phase_below_refi : assert (dut.acc_r[r] < {1'b0, refi_r});
        a_power_state_known : assert (pwr_r[r] inside {PWR_AWAKE, PWR_PD, PWR_SR});
        a_power_hold_bound : assert (hold_r[r] <= AGE_W'(PWR_HOLD));
        a_urgent_served : assert (urgent_age_r <= 5'(URGENT_MAX));
        a_phase_since_urgent :
        assert (dut.debt_r[r] != dut.limit_hi ||
                dut.acc_r[r] <= 17'(urgent_age_r) * 17'd16 + 17'd15);
      end
    end
  end

  // environment state within its own bounds
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_abo_run_bound : assert (abo_run_r <= AGE_W'(ABO_BURST));
      a_abo_gap_bound :
      assert (abo_gap_r <= AGE_W'(ABO_GAP) && (abo_gap_r == '0 || abo_run_r == '0));
      a_grant_hold_bound : assert (grant_hold_r <= 2'd2);
    end
  end

`ifdef COVER
  // cases the proof must reach, on rank 0
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_postponed_two_hot : cover (dut.limit_hi == 5'sd2 && dut.debt_r[0] == 5'sd2 && i_temp_high);
      c_abo_on_urgent :
      cover (dut.debt_r[0] == dut.limit_hi && take && abo_now && i_prac_req.req.rank == '0 &&
             maint.cmd == CMD_RFMAB);
      c_urgent_ref_hot : cover (dut.debt_r[0] == dut.limit_hi && dut.refab_seen[0] && i_temp_high);
      c_pulled_in : cover (dut.limit_lo == -5'sd1 && dut.debt_r[0] == -5'sd1);
    end
  end
`endif

endmodule
