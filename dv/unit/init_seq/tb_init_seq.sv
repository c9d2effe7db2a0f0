// Unit testbench of the init and power sequencer, with a cycle model of both issue stages and of
// the subchannel registers around them
module tb_init_seq;
  import tmc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NEVER = -(1 << 30);
  localparam int MRR_LATENCY = 6;
  localparam int OBLIGATION_LIMIT = 40;
  localparam int WAKE_LIMIT = 12;
  localparam int COPY_QUIET_CYCLES = 4;
  localparam int MAX_ERRORS = 20;
  // cycles from the end of a wait or of a pre-emption to the next program command, two of them
  // in the request and slot registers of the subchannel
  localparam int RESUME_SLACK = 10;
  // cycles from a REFab to the next opportunistic REF of its rank
  localparam int OPP_REF_GAP = 48;
  // first timing-safe window, and the cadence's RFMab and REFab counted from its first request
  localparam int TS_START = 30;
  localparam int CAD_RFM_AT = 8;
  localparam int CAD_REF_AT = 24;

  typedef enum int {
    SEQ_NONE,
    SEQ_COLD,
    SEQ_SPEED,
    SEQ_APPLY,
    // the quiesce of a DRAM reset through the register, up to the park
    SEQ_DRESET
  } seq_kind_e;

  // one expected program command
  typedef struct {
    int       instr;
    tmc_cmd_e cmd;
    int       rank;
    int       mra;
    int       mrd;
  } expect_t;

  logic                                                  clk;
  logic                                                  rst_n;
  tmc_cfg_t                                              cfg;
  tmc_timing_t                                           tim;
  tmc_seq_cfg_t                                          seq_cfg;
  tmc_seq_instr_t  [SEQ_DEPTH-1:0]                       prog;
  tmc_issue_t      [   NUM_SC-1:0][NUM_SLOTS-1:0]        issue;
  tmc_maint_req_t  [   NUM_SC-1:0]                       seq_maint;
  logic            [   NUM_SC-1:0]                       seq_own;
  logic            [   NUM_SC-1:0]                       seq_yield;
  logic            [   NUM_SC-1:0]                       seq_ack;
  tmc_pwr_e        [   NUM_SC-1:0][MAX_RANKS-1:0]        pwr_out;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        wake;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        pending;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        obligation;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        ref_urgent;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        quiet;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        ref_floor;
  logic            [   NUM_SC-1:0][MAX_RANKS-1:0]        debt_due = '0;
  logic            [   NUM_SC-1:0]                       ts_window = '0;
  logic            [   NUM_SC-1:0]                       srx_allowed = '1;
  logic                                                  ts_en = 1'b0;
  logic            [   NUM_SC-1:0]                       idle;
  logic            [   NUM_SC-1:0]                       settled;
  logic            [   NUM_SC-1:0]                       mrr_valid;
  logic            [   NUM_SC-1:0][     MR_W-1:0]        mrr_data;
  logic                                                  host_hold;
  logic                                                  tim_copy;
  logic            [   NUM_SC-1:0]                       clk_chg_req;
  logic            [   NUM_SC-1:0]                       clk_chg_ack;
  logic            [   NUM_SC-1:0]                       dram_reset_reg_n;
  logic            [   NUM_SC-1:0]                       dram_reset_n_hold;
  logic                                                  seq_parked;
  tmc_seq_status_t                                       status;

  // As in tmc_subch, the request, ownership and yield reach the issue stage through a register,
  // the slots it grants reach the sequencer through the PHY interface's slot register, and the
  // acknowledge comes back through a register. The sequencer therefore sees the command of a
  // request two cycles after it presented the request.
  tmc_maint_req_t  [   NUM_SC-1:0]                       seq_maint_r;
  logic            [   NUM_SC-1:0]                       seq_own_r;
  logic            [   NUM_SC-1:0]                       seq_yield_r;
  tmc_issue_t      [   NUM_SC-1:0][NUM_SLOTS-1:0]        slots;
  logic            [   NUM_SC-1:0]                       seq_ack_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_ack_d1 <= '0;
    end else begin
      seq_ack_d1 <= seq_ack;
    end
  end

  tmc_init_seq dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .i_cfg              (cfg),
    .i_tim              (tim),
    .i_seq_cfg          (seq_cfg),
    .i_prog             (prog),
    .i_issue            (issue),
    .o_seq_maint        (seq_maint),
    .o_seq_own          (seq_own),
    .o_seq_yield        (seq_yield),
    .i_seq_maint_ack    (seq_ack_d1),
    .o_pwr              (pwr_out),
    .i_wake             (wake),
    .i_rank_pending     (pending),
    .i_obligation       (obligation),
    .i_ref_urgent       (ref_urgent),
    .i_quiet            (quiet),
    .i_ref_floor        (ref_floor),
    .i_debt_due         (debt_due),
    .i_ts_window        (ts_window),
    .i_srx_allowed      (srx_allowed),
    .i_ts_en            (ts_en),
    .i_idle             (idle),
    .i_settled          (settled),
    .i_mrr_valid        (mrr_valid),
    .i_mrr_data         (mrr_data),
    .o_host_hold        (host_hold),
    .o_tim_copy         (tim_copy),
    .o_phy_clk_chg_req  (clk_chg_req),
    .i_phy_clk_chg_ack  (clk_chg_ack),
    .i_dram_reset_n     (dram_reset_reg_n),
    .o_dram_reset_n     (dram_reset_n_hold),
    .o_parked           (seq_parked),
    .o_status           (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // knobs
  string       test_name;
  int          num_ranks;
  int          num_cycles;
  int unsigned seed;
  int          traffic_pct;
  int          alert_permil;
  int          refresh_permil;
  int          floor_pct;
  int          urgent_permil;
  int          reset_alert_permil;
  int          stray_rate;
  // staggered urgent REFs: four per period, one per subchannel and rank, each tRFC long enough
  // that one subchannel is always busy
  int          stagger_period;
  // timing-safe windows as the PRAC manager shows them, ts_len cycles high every ts_period
  int          ts_period;
  int          ts_len;
  // refresh debt above zero, toggled at random
  int          debt_permil;

  // cycle timings of the model, in controller cycles
  int          t_mrw;
  int          t_mrd;
  int          t_mrr;
  int          t_xp;
  int          t_xs;
  int          t_cpded;
  int          t_rfc;
  int          t_rfm;
  int          t_rp;
  int          t_ras;
  int          t_quiet;
  int          t_pden;

  // model state per subchannel and rank
  int          cycle;
  int          errors;
  tmc_pwr_e    pwr_m         [NUM_SC] [MAX_RANKS];
  bit          open_m        [NUM_SC] [MAX_RANKS];
  bit          act_done      [NUM_SC] [MAX_RANKS];
  int          entries       [NUM_SC] [MAX_RANKS];
  int          any_until     [NUM_SC] [MAX_RANKS];
  int          mode_until    [NUM_SC] [MAX_RANKS];
  int          idle_until    [NUM_SC] [MAX_RANKS];
  int          prea_until    [NUM_SC] [MAX_RANKS];
  int          quiet_until   [NUM_SC] [MAX_RANKS];
  int          pden_until    [NUM_SC] [MAX_RANKS];
  int          settle_until  [NUM_SC];
  int          obligation_at [NUM_SC] [MAX_RANKS];
  // cycle in which the rank's REF reached the postponement limit
  int          urgent_at     [NUM_SC] [MAX_RANKS];
  bit          refresh_want  [NUM_SC] [MAX_RANKS];
  int          last_ref_at   [NUM_SC] [MAX_RANKS];
  int          idle_run      [NUM_SC] [MAX_RANKS];
  int          sleep_want_at [NUM_SC] [MAX_RANKS];
  int          wake_want_at  [NUM_SC] [MAX_RANKS];
  int          wake_last_at  [NUM_SC] [MAX_RANKS];
  logic        [MR_W-1:0] mode_reg[NUM_SC][MAX_RANKS][256];
  int          mrr_due       [NUM_SC] [$];
  logic        [MR_W-1:0] mrr_value[NUM_SC][$];
  logic        [MR_W-1:0] mrr_last  [NUM_SC];
  int          ack_delay     [NUM_SC];
  int          last_cmd_cycle;

  // sequence tracking
  seq_kind_e   seq_kind;
  int          seq_start;
  bit          first_done;
  int          done_events;
  int          sequences_done;
  expect_t     expect_q      [NUM_SC] [$];
  int          instr_left    [SEQ_DEPTH];
  int          wait_gap      [SEQ_DEPTH];
  int          pre_count;
  // ranks of a speed change held at the pull-in limit, and how many of them are awake
  bit          floor_m       [NUM_SC] [MAX_RANKS];
  int          floor_targets;
  int          ref_count;
  int          sre_count;
  int          srx_count;
  int          pdx_count;
  int          awake_targets;
  int          present_count;
  bit          clock_phase_seen;
  bit          acked         [NUM_SC];
  int          copy_cycle;
  // The copy cycle as the specification lets it be seen from the ports: the later clock-change
  // acknowledge plus five, and done_event of a shadow apply minus four
  int          ack_cycle;
  int          apply_copy_cycle;
  int          copies;
  int          reset_low     [NUM_SC];
  int          reset_expect  [NUM_SC] [$];
  int          counts        [tmc_cmd_e];

  function automatic int unsigned rnd();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic int rnd_below(int n);
    return int'(rnd() % n);
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("cycle %0d: %s", cycle, msg);
    if (errors > MAX_ERRORS) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit present(int r);
    return r < num_ranks;
  endfunction

  function automatic logic [MAX_RANKS-1:0] present_ranks();
    return (num_ranks == 2) ? 2'b11 : 2'b01;
  endfunction

  // programs
  function automatic tmc_seq_instr_t instr(tmc_seq_op_e op, int scs, int ranks, int mra, int mrd,
                                           int wait_cycles);
    tmc_seq_instr_t i;
    i.op          = op;
    i.sc_mask     = NUM_SC'(scs);
    i.rank_mask   = MAX_RANKS'(ranks);
    i.mra         = MR_W'(mra);
    i.mrd         = MR_W'(mrd);
    i.wait_cycles = 20'(wait_cycles);
    return i;
  endfunction


  localparam int COLD_ENTRY = 2;
  localparam int SPEED_ENTRY = 40;

  // Cold start: DRAM reset, a wait, MRWs, ZQ calibration start and latch, MRRs. The entries
  // before it must never run. Speed change: an MRW, a wait and an MRR.
  task automatic load_fixed_programs();
    prog = '0;
    for (int i = 0; i < SEQ_DEPTH; i++) prog[i] = instr(SEQ_MRW, 3, 3, 8'hEE, 8'hEE, 0);
    prog[2]  = instr(SEQ_RESET, 3, 0, 0, 0, 5);
    prog[3]  = instr(SEQ_WAIT, 0, 0, 0, 0, 8);
    prog[4]  = instr(SEQ_MRW, 3, 3, 8'h10, 8'hA1, 0);
    prog[5]  = instr(SEQ_MRW, 1, 1, 8'h11, 8'hB2, 0);
    prog[6]  = instr(SEQ_MPC, 3, 3, 8'h55, 8'h05, 0);
    prog[7]  = instr(SEQ_WAIT, 0, 0, 0, 0, 30);
    prog[8]  = instr(SEQ_MPC, 3, 3, 0, 8'h04, 0);
    prog[9]  = instr(SEQ_MRR, 2, 2, 8'h10, 8'h77, 0);
    prog[10] = instr(SEQ_MRR, 3, 1, 8'h11, 0, 0);
    prog[11] = instr(SEQ_END, 0, 0, 0, 0, 0);
    prog[40] = instr(SEQ_MRW, 3, 3, 8'h20, 8'h33, 0);
    prog[41] = instr(SEQ_WAIT, 0, 0, 0, 0, 4);
    prog[42] = instr(SEQ_MRR, 3, 1, 8'h20, 0, 0);
    prog[43] = instr(SEQ_END, 0, 0, 0, 0, 0);
  endtask

  localparam int PREEMPT_WAIT = 40;

  // Cold start with a quiet wait for tZQCAL (entry 7, targets on both subchannels) and a plain
  // wait (entry 9), both long enough for a pre-emption to fit inside
  task automatic load_preempt_programs();
    load_fixed_programs();
    prog[7]  = instr(SEQ_WAIT, 3, 3, 0, 0, PREEMPT_WAIT);
    prog[9]  = instr(SEQ_WAIT, 0, 0, 0, 0, PREEMPT_WAIT);
    prog[10] = instr(SEQ_MRR, 2, 2, 8'h10, 8'h77, 0);
    prog[11] = instr(SEQ_MRR, 3, 1, 8'h11, 0, 0);
    prog[12] = instr(SEQ_END, 0, 0, 0, 0, 0);
  endtask

  // random instructions from the cold entry, ending at a random END or at the last entry
  task automatic load_random_program(bit full);
    int last;
    load_fixed_programs();
    last = full ? SEQ_DEPTH - 1 : COLD_ENTRY + 6 + rnd_below(20);
    for (int i = COLD_ENTRY; i <= last; i++) begin
      int kind;
      kind = rnd_below(10);
      if (kind < 4) begin
        prog[i] = instr(SEQ_MRW, rnd_below(4), rnd_below(4), rnd_below(256), rnd_below(256), 0);
      end else if (kind < 5) begin
        prog[i] = instr(SEQ_MRR, rnd_below(4), rnd_below(4), rnd_below(256), 0, 0);
      end else if (kind < 7) begin
        prog[i] = instr(SEQ_MPC, rnd_below(4), rnd_below(4), 0, rnd_below(256), 0);
      end else if (kind < 9) begin
        prog[i] = instr(SEQ_WAIT, 0, 0, 0, 0, rnd_below(12));
      end else begin
        prog[i] = instr(SEQ_RESET, rnd_below(4), 0, 0, 0, rnd_below(6));
      end
    end
    if (!full) prog[last+1] = instr(SEQ_END, 0, 0, 0, 0, 0);
  endtask

  // expected commands of a program run, from the instruction semantics
  function automatic void expect_program(int entry);
    for (int pc = entry; pc < SEQ_DEPTH; pc++) begin
      tmc_seq_instr_t i;
      i = prog[pc];
      if (i.op == SEQ_END || int'(i.op) > int'(SEQ_RESET)) break;
      if (i.op == SEQ_WAIT) wait_gap[pc] = int'(i.wait_cycles);
      if (i.op == SEQ_RESET) begin
        wait_gap[pc] = int'(i.wait_cycles);
        for (int sc = 0; sc < NUM_SC; sc++) begin
          if (i.sc_mask[sc]) reset_expect[sc].push_back(int'(i.wait_cycles));
        end
      end
      if (i.op inside {SEQ_MRW, SEQ_MRR, SEQ_MPC}) begin
        for (int sc = 0; sc < NUM_SC; sc++) begin
          for (int r = 0; r < MAX_RANKS; r++) begin
            expect_t e;
            if (!i.sc_mask[sc] || !i.rank_mask[r] || !present(r)) continue;
            e.instr = pc;
            e.cmd   = (i.op == SEQ_MRW) ? CMD_MRW : (i.op == SEQ_MRR) ? CMD_MRR : CMD_MPC;
            e.rank  = r;
            e.mra   = (i.op == SEQ_MPC) ? 0 : int'(i.mra);
            e.mrd   = (i.op == SEQ_MRR) ? 0 : int'(i.mrd);
            expect_q[sc].push_back(e);
            instr_left[pc]++;
          end
        end
      end
    end
  endfunction

  function automatic void clear_tracking();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      expect_q[sc].delete();
      reset_expect[sc].delete();
      reset_low[sc] = 0;
    end
    for (int i = 0; i < SEQ_DEPTH; i++) begin
      instr_left[i] = 0;
      wait_gap[i]   = 0;
    end
    foreach (instr_started[s2, i]) instr_started[s2][i] = 1'b0;
    prea_started     = 1'b0;
    extra_last       = NEVER;
    pre_count        = 0;
    ref_count        = 0;
    sre_count        = 0;
    srx_count        = 0;
    pdx_count        = 0;
    awake_targets    = -1;
    floor_targets    = 0;
    clock_phase_seen = 1'b0;
    copies           = 0;
    last_cmd_cycle   = NEVER;
    foreach (target_times[s2, r2]) target_times[s2][r2].delete();
    for (int sc = 0; sc < NUM_SC; sc++) acked[sc] = 1'b0;
  endfunction

  function automatic void clear_model();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        pwr_m[sc][r]         = PWR_AWAKE;
        open_m[sc][r]        = 1'b0;
        entries[sc][r]       = 0;
        any_until[sc][r]     = NEVER;
        mode_until[sc][r]    = NEVER;
        idle_until[sc][r]    = NEVER;
        prea_until[sc][r]    = NEVER;
        quiet_until[sc][r]   = NEVER;
        pden_until[sc][r]    = NEVER;
        obligation_at[sc][r] = NEVER;
        urgent_at[sc][r]     = NEVER;
        refresh_want[sc][r]  = 1'b0;
        last_ref_at[sc][r]   = NEVER;
        floor_m[sc][r]       = 1'b0;
        idle_run[sc][r]      = 0;
        sleep_want_at[sc][r] = NEVER;
        wake_want_at[sc][r]  = NEVER;
        wake_last_at[sc][r]  = NEVER;
        target_last[sc][r]   = NEVER;
        for (int a = 0; a < 256; a++) mode_reg[sc][r][a] = MR_W'(a ^ (sc * 16 + r * 4 + 1));
      end
      settle_until[sc] = NEVER;
      prev_obligation[sc] = 1'b0;
      prev_urgent[sc] = 1'b0;
      mrr_due[sc].delete();
      mrr_value[sc].delete();
      mrr_last[sc] = '0;
      ack_delay[sc] = 0;
    end
    seq_kind   = SEQ_NONE;
    first_done = 1'b0;
    copy_cycle = NEVER;
    ack_cycle = NEVER;
    apply_copy_cycle = NEVER;
    clear_tracking();
  endfunction

  // issue-stage and timing model
  function automatic bit rank_quiet(int sc, int r);
    return cycle >= quiet_until[sc][r];
  endfunction

  function automatic bit legal(int sc, int r, tmc_cmd_e c);
    bit awake;
    bit base;
    awake = pwr_m[sc][r] == PWR_AWAKE;
    base  = cycle >= any_until[sc][r];
    case (c)
      CMD_PDX:          return pwr_m[sc][r] == PWR_PD && base;
      CMD_SRX:          return pwr_m[sc][r] == PWR_SR && base;
      CMD_PREAB:        return awake && base && cycle >= prea_until[sc][r];
      CMD_REFAB:
      return awake && base && !open_m[sc][r] && cycle >= idle_until[sc][r] && rank_quiet(sc, r);
      CMD_RFMAB:        return awake && base && !open_m[sc][r] && cycle >= idle_until[sc][r];
      CMD_PDE, CMD_SRE:
      return awake && base && !open_m[sc][r] && cycle >= idle_until[sc][r] && rank_quiet(sc, r)
        && cycle >= pden_until[sc][r];
      CMD_MRW, CMD_MPC: return awake && base && !open_m[sc][r] && cycle >= mode_until[sc][r];
      CMD_MRR:          return awake && base && cycle >= mode_until[sc][r];
      CMD_ACT:          return awake && base && cycle >= idle_until[sc][r];
      default:          return 1'b0;
    endcase
  endfunction

  function automatic void settle(int sc, int limit);
    settle_until[sc] = imax(settle_until[sc], limit);
  endfunction

  // state changes of one issued command
  function automatic void apply(int sc, tmc_phy_cmd_t c);
    int r;
    r = int'(c.rank);
    case (c.cmd)
      CMD_ACT: begin
        open_m[sc][r]      = 1'b1;
        prea_until[sc][r]  = cycle + t_ras;
        quiet_until[sc][r] = cycle + t_quiet;
        settle(sc, imax(prea_until[sc][r], quiet_until[sc][r]));
      end
      CMD_RD, CMD_WR: begin
        pden_until[sc][r] = cycle + t_pden;
        settle(sc, pden_until[sc][r]);
      end
      CMD_PREAB: begin
        open_m[sc][r]      = 1'b0;
        idle_until[sc][r]  = cycle + t_rp;
        quiet_until[sc][r] = cycle + t_quiet;
        settle(sc, imax(idle_until[sc][r], quiet_until[sc][r]));
      end
      CMD_REFAB, CMD_RFMAB: begin
        any_until[sc][r] = cycle + ((c.cmd == CMD_REFAB) ? t_rfc : t_rfm);
        settle(sc, any_until[sc][r]);
      end
      CMD_MRW: begin
        any_until[sc][r]  = cycle + t_mrw;
        mode_until[sc][r] = cycle + t_mrd;
        mode_reg[sc][r][c.mra] = c.mrd;
        settle(sc, imax(any_until[sc][r], mode_until[sc][r]));
      end
      CMD_MPC: begin
        mode_until[sc][r] = cycle + t_mrd;
        settle(sc, mode_until[sc][r]);
      end
      CMD_MRR: begin
        any_until[sc][r] = cycle + t_mrr;
        mrr_due[sc].push_back(cycle + MRR_LATENCY);
        mrr_value[sc].push_back(mode_reg[sc][r][c.mra]);
        settle(sc, any_until[sc][r]);
      end
      CMD_PDE, CMD_SRE: begin
        pwr_m[sc][r]     = (c.cmd == CMD_PDE) ? PWR_PD : PWR_SR;
        any_until[sc][r] = cycle + t_cpded;
        settle(sc, any_until[sc][r]);
        if (c.cmd == CMD_SRE) begin
          refresh_want[sc][r] = 1'b0;
          urgent_at[sc][r]    = NEVER;
        end
      end
      CMD_PDX, CMD_SRX: begin
        pwr_m[sc][r]     = PWR_AWAKE;
        any_until[sc][r] = cycle + ((c.cmd == CMD_PDX) ? t_xp : t_xs);
        settle(sc, any_until[sc][r]);
      end
      default: ;
    endcase
    if (c.cmd == CMD_RFMAB) obligation_at[sc][r] = NEVER;
    if (cad_want[sc][r] && c.cmd == (cad_ref[sc][r] ? CMD_REFAB : CMD_RFMAB)) begin
      cad_want[sc][r] = 1'b0;
      cad_issued++;
    end
    if (c.cmd == CMD_REFAB) begin
      last_ref_at[sc][r]  = cycle;
      refresh_want[sc][r] = 1'b0;
      urgent_at[sc][r]    = NEVER;
    end
    if (counts.exists(c.cmd)) counts[c.cmd]++;
    else counts[c.cmd] = 1;
  endfunction

  function automatic tmc_phy_cmd_t make_cmd(tmc_cmd_e c, int r, int mra, int mrd);
    tmc_phy_cmd_t x;
    x       = '0;
    x.valid = 1'b1;
    x.cmd   = c;
    x.rank  = RANK_W'(r);
    x.mra   = MR_W'(mra);
    x.mrd   = MR_W'(mrd);
    x.phase = PHASE_W'(rnd_below(NUM_PHASES));
    return x;
  endfunction

  // a maintenance request as the issue stage treats it: PREab first for a drain of an open rank
  function automatic tmc_phy_cmd_t try_maint(int sc, tmc_maint_req_t q);
    tmc_phy_cmd_t none;
    int           r;
    none = '0;
    r    = int'(q.rank);
    if (!q.valid) return none;
    if (q.drain && open_m[sc][r] && pwr_m[sc][r] == PWR_AWAKE) begin
      if (legal(sc, r, CMD_PREAB)) return make_cmd(CMD_PREAB, r, 0, 0);
      return none;
    end
    if (legal(sc, r, q.cmd)) return make_cmd(q.cmd, r, int'(q.mra), int'(q.mrd));
    return none;
  endfunction

  function automatic tmc_maint_req_t stub_request(int sc);
    tmc_maint_req_t q;
    q = '0;
    if (seq_own_r[sc]) return q;
    // the oldest obligation first, with ACTs to obligated ranks held back
    for (int r = 0; r < num_ranks; r++) begin
      if (obligation_at[sc][r] != NEVER && pwr_m[sc][r] == PWR_AWAKE
          && cycle >= obligation_at[sc][r] + rfm_delay
          && (!q.valid || obligation_at[sc][r] < obligation_at[sc][q.rank])) begin
        q.valid = 1'b1;
        q.cmd   = CMD_RFMAB;
        q.rank  = RANK_W'(r);
        q.drain = 1'b1;
      end
    end
    // then the cadence's RFMab and REFab, which a yielded subchannel takes as well
    for (int r = 0; r < num_ranks && !q.valid; r++) begin
      if (cad_want[sc][r] && pwr_m[sc][r] == PWR_AWAKE) begin
        q.valid = 1'b1;
        q.cmd   = cad_ref[sc][r] ? CMD_REFAB : CMD_RFMAB;
        q.rank  = RANK_W'(r);
        q.drain = 1'b1;
      end
    end
    // then the urgent REF, which is all a yielded subchannel takes beside those RFMab
    for (int r = 0; r < num_ranks && !q.valid; r++) begin
      if (urgent_at[sc][r] != NEVER && pwr_m[sc][r] == PWR_AWAKE) begin
        q.valid     = 1'b1;
        q.cmd       = CMD_REFAB;
        q.rank      = RANK_W'(r);
        q.drain     = 1'b1;
        q.block_act = 1'b1;
      end
    end
    if (seq_yield_r[sc]) return q;
    for (int r = 0; r < num_ranks && !q.valid; r++) begin
      if (refresh_want[sc][r] && pwr_m[sc][r] == PWR_AWAKE) begin
        q.valid = 1'b1;
        q.cmd   = CMD_REFAB;
        q.rank  = RANK_W'(r);
        q.drain = 1'b1;
      end
    end
    return q;
  endfunction

  // test scenario knobs
  bit          pd_on;
  bit          trace;
  int          rfm_delay;
  bit          preempt_test;
  bit          instr_started [NUM_SC] [SEQ_DEPTH];
  bit          prea_started;
  bit          prev_obligation[NUM_SC];
  bit          prev_urgent   [NUM_SC];
  // pre-emption by an urgent REF instead of an obligation at the directed points, or by both
  bit          preempt_ref;
  bit          preempt_both;
  // cycles yielded inside the quiet wait for an urgent REF after every obligation closed, and
  // while an obligation was open on the other subchannel only
  int          wait_ref_yields;
  int          cross_ref_yields;
  bit          prev_yield    [NUM_SC];
  int          urgents;
  int          rejects;
  bit          rejected_expect;
  bit          rejected_next;
  int          reset_drops;
  int          quiet_max;
  int          target_last   [NUM_SC] [MAX_RANKS];
  // cycles of the commands to each rank since the last program command
  int          target_times  [NUM_SC] [MAX_RANKS] [$];
  int          extra_last;
  int          preempts;
  // pre-emption triggers: the obligation opens on inject_sc in cycle inject_at
  int          inject_at;
  int          inject_sc;
  bit          fired         [8];
  bit          pulse_all;
  bit          stray_pulses;
  int          pd_idle;
  bit          sr_toggle;
  int          pulse_cycle[$];
  seq_kind_e   pulse_kind[$];
  int          reset_at;
  bit          reset_in_prog;
  // DRAM reset through the register: cleared from the first idle cycle at or after dreset_at,
  // released dreset_len cycles after the pin fell, with a cold start in the same cycle
  int          dreset_at;
  int          dreset_len;
  int          dreset_mask;
  bit          parked;
  int          parked_at;
  int          parks;
  int          parked_cycles;
  bit          prev_hold;
  logic [NUM_SC-1:0] prev_req;
  logic [NUM_SC-1:0] prev_ack;
  logic [NUM_SC-1:0] prev_reset_hold;
  logic [MR_W-1:0] mrr_shown[NUM_SC];
  bit          mrr_valid_m;
  int          last_instr;
  int          sequences_started;
  tmc_phy_cmd_t slot_cmd[NUM_SC][NUM_SLOTS];
  bit          slot_seq[NUM_SC];
  int          grant_hold[NUM_SC];
  tmc_cmd_e    grant_cmd[NUM_SC];
  logic [RANK_W-1:0] grant_rank[NUM_SC];
  // The sequencer's power state in this cycle lacks the commands of the last two cycles (one
  // in the slot register, one in its own), so it is the model's of two cycles back.
  tmc_pwr_e    pwr_dut       [NUM_SC] [MAX_RANKS];
  tmc_pwr_e    pwr_lag       [NUM_SC] [MAX_RANKS];
  bit          mrr_clear_next;
  // The window input rises in cycle ts_rise. The cadence decides its first request
  // TS_SEQ_AHEAD - 1 cycles later and presents it in the cycle after, which is when the slots
  // must be free. A sequencer entry to sleep granted from ts_rise + TS_SEQ_AHEAD - 2 on would be
  // on the pins as the cadence decides its request.
  int          ts_rise;
  int          ts_last;
  // The cadence of a window asks for the RFMab of rank 0 in cycle ts_point. It takes the power
  // states two cycles earlier, from the commands up to ts_point - 3, and a rank asleep then gets
  // no slot in the window. An SRX may be decided only in ts_point - 4 and ts_point - 3, so it is
  // granted in ts_point - 2 or ts_point - 1, after the cadence has taken the states.
  int          ts_point;
  bit          ts_asleep     [NUM_SC] [MAX_RANKS];
  int          srx_in_window;
  bit          cad_want      [NUM_SC] [MAX_RANKS];
  bit          cad_ref       [NUM_SC] [MAX_RANKS];
  int          ts_windows;
  int          cad_issued;
  int          ts_paused;
  bit          window_prev   [2] [NUM_SC];
  bit          debt_prev     [2] [NUM_SC] [MAX_RANKS];
  int          debt_blocked;
  // a window, or its aftermath until the subchannel's timers have run out
  bit          prev_pause    [NUM_SC];
  // Inputs of the power units two cycles back, when they decided the request that the issue
  // stage grants now (their own request register, then the subchannel's), and the idle count
  // up to that cycle
  bit          pd_on_prev    [2];
  logic [MAX_RANKS-1:0] sr_req_prev[2];
  bit          obligation_prev[2][NUM_SC];
  bit          pending_prev  [2] [NUM_SC] [MAX_RANKS];
  bit          wake_prev     [2] [NUM_SC] [MAX_RANKS];
  int          idle_prev     [NUM_SC] [MAX_RANKS];

  function automatic bit ts_free_slots();
    return ts_rise != NEVER && cycle >= ts_rise + TS_SEQ_AHEAD && cycle <= ts_last;
  endfunction

  function automatic bit ts_srx_slot();
    return ts_point != NEVER && (cycle == ts_point - 2 || cycle == ts_point - 1);
  endfunction

  function automatic bit ts_no_entry();
    return ts_rise != NEVER && cycle >= ts_rise + TS_SEQ_AHEAD - 2 && cycle <= ts_last;
  endfunction

  function automatic bit sc_urgent_dut(int sc);
    for (int r = 0; r < num_ranks; r++) if (ref_urgent[sc][r] && pwr_dut[sc][r] == PWR_AWAKE) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit sc_obligation(int sc);
    for (int r = 0; r < MAX_RANKS; r++) if (obligation_at[sc][r] != NEVER) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit sc_urgent(int sc);
    for (int r = 0; r < MAX_RANKS; r++) if (urgent_at[sc][r] != NEVER) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_obligation();
    for (int sc = 0; sc < NUM_SC; sc++) if (sc_obligation(sc)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit model_idle();
    for (int sc = 0; sc < NUM_SC; sc++)
    for (int r = 0; r < MAX_RANKS; r++) if (entries[sc][r] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit all_asleep();
    for (int sc = 0; sc < NUM_SC; sc++)
    for (int r = 0; r < num_ranks; r++) if (pwr_m[sc][r] != PWR_SR) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int count_not_sr();
    int n;
    n = 0;
    for (int sc = 0; sc < NUM_SC; sc++)
    for (int r = 0; r < num_ranks; r++) if (pwr_m[sc][r] != PWR_SR) n++;
    return n;
  endfunction

  // start a sequence by its command pulse
  function automatic void start_sequence(seq_kind_e kind);
    clear_tracking();
    seq_kind  = kind;
    seq_start = cycle;
    sequences_started++;
    seq_cfg.cold_start   = kind == SEQ_COLD;
    seq_cfg.speed_change = kind == SEQ_SPEED;
    seq_cfg.shadow_apply = kind == SEQ_APPLY;
    if (kind == SEQ_COLD) begin
      expect_program(COLD_ENTRY);
      last_instr = COLD_ENTRY - 1;
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        floor_m[sc][r] = 1'b0;
        if (kind == SEQ_SPEED && floor_pct > 0) floor_m[sc][r] = rnd_below(100) < floor_pct;
      end
    end
    if (kind == SEQ_SPEED) begin
      expect_program(SPEED_ENTRY);
      last_instr = SPEED_ENTRY - 1;
    end
    last_cmd_cycle = cycle;
  endfunction

  function automatic void end_sequence();
    int all;
    all = NUM_SC * num_ranks;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (expect_q[sc].size() != 0) begin
        error($sformatf("sequence ended with %0d program commands of subchannel %0d missing",
                        expect_q[sc].size(), sc));
      end
      if (reset_expect[sc].size() != 0) error("sequence ended with a DRAM reset missing");
    end
    case (seq_kind)
      SEQ_COLD: begin
        if (first_done && pre_count != all) error($sformatf("cold restart: %0d PREab", pre_count));
      end
      SEQ_SPEED: begin
        if (pre_count != targets() || ref_count != refresh_targets() || sre_count != targets())
        begin
          error($sformatf("speed change: %0d PREab, %0d REFab, %0d SRE for %0d ranks", pre_count,
                          ref_count, sre_count, awake_targets));
        end
        if (srx_count != all) error($sformatf("speed change: %0d SRX", srx_count));
        if (copies != 1 || !acked[0] || !acked[1] || !clock_phase_seen) begin
          error("speed change: copy or clock handshake");
        end
      end
      SEQ_APPLY: begin
        if (copies != 1) error("shadow apply without exactly one copy");
        if (pre_count != targets()) error($sformatf("shadow apply: %0d PREab", pre_count));
      end
      default: error("sequence end with no sequence started");
    endcase
    seq_kind   = SEQ_NONE;
    first_done = 1'b1;
    for (int sc = 0; sc < NUM_SC; sc++) for (int r = 0; r < MAX_RANKS; r++) floor_m[sc][r] = 1'b0;
    sequences_done++;
  endfunction

  // registered outputs and status, before this cycle's commands
  function automatic void check_outputs();
    // The register's DRAM reset parks the sequencer once the quiesce is done. The pin falls in
    // that cycle, init_done with it, and the slots stay owned until the next cold start.
    if (seq_kind == SEQ_DRESET && !parked && dram_reset_n_hold !== '1) begin
      if (pre_count != NUM_SC * num_ranks || !model_idle() || count_not_sr() != NUM_SC * num_ranks) begin
        error($sformatf("DRAM reset parked after %0d PREab, queues idle %b", pre_count, model_idle()));
      end
      parked     = 1'b1;
      parked_at  = cycle;
      first_done = 1'b0;
      seq_kind   = SEQ_NONE;
      parks++;
    end
    if (parked && cycle > parked_at + dreset_len) parked = 1'b0;
    if (parked) begin
      if (dram_reset_n_hold !== dram_reset_reg_n) error("parked, and the pin differs from the register");
      if (seq_own !== '1 || !host_hold || status.busy || status.init_done) begin
        error("parked without slots, host hold, or with busy or init_done set");
      end
    end else if (seq_kind == SEQ_DRESET && dram_reset_n_hold !== '1) begin
      error("pin low before the park");
    end
    // The refresh engines are held while parked, so the park flag must drop exactly in the
    // cycle after the cold start is taken (cycle 0 after a reset, or the release of a DRAM reset).
    if (seq_parked !== (cycle == 0 || parked)) begin
      error($sformatf("o_parked is %b, expected %b", seq_parked, cycle == 0 || parked));
    end
    if (seq_parked === 1'b1) parked_cycles++;
    if (status.cmd_rejected !== rejected_expect) begin
      error($sformatf("cmd_rejected is %b, the pulses of the previous cycle give %b",
                      status.cmd_rejected, rejected_expect));
    end
    if (status.cmd_rejected === 1'b1) rejects++;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (pwr_out[sc][r] !== pwr_dut[sc][r]) begin
          error($sformatf("o_pwr[%0d][%0d] is %s, commands say %s", sc, r, pwr_out[sc][r].name(),
                          pwr_dut[sc][r].name()));
        end
        if (status.pwr[sc][r] !== 2'(pwr_dut[sc][r])) error("status power state");
      end
    end
    if (prev_hold && !host_hold) end_sequence();
    if (!first_done && ((seq_own | seq_yield) !== '1 || host_hold !== 1'b1)) begin
      error("slots or host ports released before the first cold start ended");
    end
    if (first_done && status.busy !== host_hold) error("busy differs from the host hold");
    if (status.init_done !== first_done) begin
      error("init_done does not follow the end of the first cold start");
    end
    if (status.done_event !== (prev_hold && !host_hold)) error("done event");
    if (status.done_event && apply_copy_cycle != NEVER) begin
      if (cycle != apply_copy_cycle + 4) begin
        error($sformatf("done_event %0d cycles after the copy of a shadow apply",
                        cycle - apply_copy_cycle));
      end
      apply_copy_cycle = NEVER;
    end
    if (host_hold && !prev_hold && seq_kind == SEQ_NONE) error("host hold without a sequence");
    if (seq_kind != SEQ_NONE && first_done && cycle == seq_start + 1 && !host_hold) begin
      error("command pulse ignored in normal operation");
    end

    // Yield follows the obligations of the previous cycle, and no instruction or precharge step
    // starts in the cycle after an obligation was open.
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (seq_yield[sc] && (seq_own[sc] || seq_maint[sc].valid)) begin
        error($sformatf("subchannel %0d yielded while owned or requested", sc));
      end
      if (seq_yield[sc] && !prev_obligation[sc] && !prev_urgent[sc] && !prev_pause[sc]) begin
        error($sformatf("subchannel %0d yielded with no obligation, urgent REF or window", sc));
      end
    end

    // From the cadence's first request to the end of the window the sequencer neither owns the
    // slots nor presents a request, except the PDX of a rank that the window wakes. The slots of
    // a subchannel whose ranks are all in self-refresh stay empty anyway, and a RESET
    // instruction keeps its subchannels while their pin is low.
    for (int sc = 0; sc < NUM_SC; sc++) begin
      bit all_sr;
      bit in_reset;
      all_sr = 1'b1;
      for (int r = 0; r < num_ranks; r++) if (pwr_m[sc][r] != PWR_SR) all_sr = 1'b0;
      in_reset = !prev_reset_hold[sc] || !dram_reset_n_hold[sc];
      if (ts_free_slots() && !(ts_srx_slot() && seq_maint_r[sc].valid
                               && seq_maint_r[sc].cmd == CMD_SRX)
          && (seq_own_r[sc] && !all_sr && !in_reset || seq_maint_r[sc].valid
              && seq_maint_r[sc].cmd != CMD_PDX)) begin
        error($sformatf("subchannel %0d held inside a timing-safe window: own %b, %s request",
                        sc, seq_own_r[sc], seq_maint_r[sc].valid ? seq_maint_r[sc].cmd.name()
                        : "no"));
      end
    end

    // A yield lasts until the obligations have closed and no REF is urgent, so the urgent REF of
    // a rank goes out between the RFMab even inside a quiet wait.
    for (int sc = 0; sc < NUM_SC; sc++) begin
      bit in_wait;
      in_wait = seq_kind == SEQ_COLD && last_instr == 6 && instr_left[6] == 0;
      if (seq_own[sc] && prev_yield[sc] && prev_urgent[sc]) begin
        error($sformatf("subchannel %0d owned again while a REF was urgent on it", sc));
      end
      if (in_wait && seq_yield[sc] && prev_urgent[sc] && !prev_obligation[sc]) begin
        if (prev_obligation[1-sc]) cross_ref_yields++;
        else wait_ref_yields++;
      end
    end
    // no REFab is asked for a rank at the pull-in limit
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (seq_maint[sc].valid && seq_maint[sc].cmd == CMD_REFAB && floor_m[sc][seq_maint[sc].rank]) begin
        error($sformatf("REFab request for %0d.%0d at the pull-in limit", sc, seq_maint[sc].rank));
      end
    end
    // sleep entries, refreshes and precharges step aside for an open obligation
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (seq_maint[sc].valid && |obligation[sc]
          && seq_maint[sc].cmd inside {CMD_PDE, CMD_SRE, CMD_REFAB, CMD_PREAB}) begin
        error($sformatf("%s request on subchannel %0d under an open obligation",
                        seq_maint[sc].cmd.name(), sc));
      end
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      tmc_maint_req_t q;
      bit             start;
      q     = seq_maint[sc];
      start = 1'b0;
      if (!q.valid || !host_hold || seq_kind == SEQ_NONE) continue;
      // the request of a command granted in the last two cycles, not yet seen by the sequencer
      if (grant_hold[sc] > 0 && q.cmd == grant_cmd[sc] && q.rank == grant_rank[sc]) continue;
      if (q.cmd inside {CMD_MRW, CMD_MRR, CMD_MPC} && expect_q[sc].size() != 0
          && !instr_started[sc][expect_q[sc][0].instr]) begin
        instr_started[sc][expect_q[sc][0].instr] = 1'b1;
        start = 1'b1;
      end
      if (q.cmd == CMD_PREAB && !prea_started) begin
        prea_started = 1'b1;
        start        = 1'b1;
      end
      if (start && (prev_obligation[0] || prev_obligation[1])) begin
        error($sformatf("%s step started on subchannel %0d under an open obligation",
                        q.cmd.name(), sc));
      end
      // A command instruction starts on each subchannel once no REF is urgent there.
      if (start && q.cmd != CMD_PREAB && prev_urgent[sc]) begin
        error($sformatf("%s instruction started on subchannel %0d while a REF was urgent",
                        q.cmd.name(), sc));
      end
    end

    // timing set copy
    if (tim_copy) begin
      if (!(seq_kind inside {SEQ_SPEED, SEQ_APPLY})) error("copy outside a speed change or apply");
      if (seq_own !== '1 || !host_hold) error("copy while the slots are not owned");
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (cycle < settle_until[sc]) error($sformatf("copy with subchannel %0d not settled", sc));
      end
      if (seq_kind == SEQ_SPEED && !(acked[0] && acked[1] && all_asleep())) begin
        error("copy before the clock change was acknowledged");
      end
      if (seq_kind == SEQ_SPEED && cycle != ack_cycle + 5) begin
        error($sformatf("copy %0d cycles after the later acknowledge", cycle - ack_cycle));
      end
      if (seq_kind == SEQ_APPLY) apply_copy_cycle = cycle;
      if (prev_urgent[0] || prev_urgent[1]) error("copy decided while a REF was urgent");
      copies++;
      copy_cycle = cycle;
    end

    // clock-change handshake
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (clk_chg_req[sc] && !prev_req[sc]) begin
        if (seq_kind != SEQ_SPEED || acked[sc]) error("clock-change request outside its step");
        if (!all_asleep() || any_obligation() || sre_count != targets()) begin
          error("clock-change request before every rank is in self-refresh");
        end
        clock_phase_seen = 1'b1;
      end
      if (prev_req[sc] && !prev_ack[sc] && !clk_chg_req[sc]) error("request dropped before ack");
      if (prev_req[sc] && prev_ack[sc]) begin
        if (clk_chg_req[sc]) error("request held after its acknowledge");
        acked[sc] = 1'b1;
        ack_cycle = cycle - 1;
      end
    end

    // DRAM reset from the program, with no command on the slot register while it is held
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (!dram_reset_n_hold[sc] && (issue[sc][0].cmd.valid || issue[sc][1].cmd.valid)) begin
        error($sformatf("command on subchannel %0d while the DRAM reset is held", sc));
      end
      if (!dram_reset_n_hold[sc] && !dram_reset_reg_n[sc]) begin
        if (!parked) error("pin low from the register while not parked");
      end else if (!dram_reset_n_hold[sc]) begin
        reset_low[sc]++;
        if (reset_expect[sc].size() == 0) error("DRAM reset held with no RESET instruction");
      end else if (!prev_reset_hold[sc] && reset_low[sc] != 0 && reset_expect[sc].size() != 0)
      begin
        int n;
        n = reset_expect[sc].pop_front();
        if (reset_low[sc] < n || reset_low[sc] > n + 2) begin
          error($sformatf("DRAM reset of subchannel %0d held %0d cycles for a wait of %0d", sc,
                          reset_low[sc], n));
        end
        reset_low[sc] = 0;
      end
    end

    // MRR capture
    if (status.mrr_valid !== mrr_valid_m) error("mrr_valid differs from the MRR returns");
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (status.mrr_data[sc] !== mrr_shown[sc]) begin
        error($sformatf("mrr_data[%0d] is %h, expected %h", sc, status.mrr_data[sc],
                        mrr_shown[sc]));
      end
    end
  endfunction

  // a program command from the sequencer
  function automatic void check_program_cmd(int sc, tmc_phy_cmd_t c);
    expect_t e;
    int      gap;
    if (expect_q[sc].size() == 0) begin
      error($sformatf("unexpected %s on subchannel %0d", c.cmd.name(), sc));
      return;
    end
    e = expect_q[sc].pop_front();
    if (c.cmd != e.cmd || int'(c.rank) != e.rank || int'(c.mra) != e.mra
        || int'(c.mrd) != e.mrd) begin
      error($sformatf("subchannel %0d: %s rank %0d %h %h, program entry %0d says %s rank %0d %h %h",
                      sc, c.cmd.name(), c.rank, c.mra, c.mrd, e.instr, e.cmd.name(), e.rank,
                      e.mra, e.mrd));
    end
    for (int k = 0; k < e.instr; k++) begin
      if (instr_left[k] != 0) error($sformatf("entry %0d started before entry %0d ended", e.instr, k));
    end
    gap = 0;
    for (int k = last_instr + 1; k < e.instr; k++) gap += wait_gap[k];
    if (cycle - last_cmd_cycle < gap) begin
      error($sformatf("entry %0d issued %0d cycles after the last command, waits need %0d",
                      e.instr, cycle - last_cmd_cycle, gap));
    end
    if (e.instr != last_instr) check_resume(e.instr, gap);
    if (seq_kind == SEQ_SPEED && (copies != 1 || srx_count != NUM_SC * num_ranks)) begin
      error("speed-change program before every rank left self-refresh");
    end
    if (seq_kind == SEQ_COLD && first_done && pre_count != NUM_SC * num_ranks) begin
      error("cold restart program before every rank was precharged");
    end
    instr_left[e.instr]--;
    if (e.instr != last_instr) begin
      foreach (target_times[s2, r2]) target_times[s2][r2].delete();
      last_instr     = e.instr;
      last_cmd_cycle = cycle;
    end else begin
      last_cmd_cycle = cycle;
    end
  endfunction

  // A quiet wait ends only after its full time without a command to its targets. Plain waits
  // keep running through a pre-emption, so in the pre-emption test the next instruction
  // follows the later of the wait and the end of the pre-emption closely.
  function automatic void check_resume(int next, int gap);
    int latest;
    latest = last_cmd_cycle + gap;
    for (int k = last_instr + 1; k < next; k++) begin
      tmc_seq_instr_t i;
      int             times[$];
      int             quiet_end;
      i = prog[k];
      if (i.op != SEQ_WAIT || i.sc_mask == '0 || (i.rank_mask & present_ranks()) == '0) continue;
      // The wait ends after its full length without a command to its targets. An urgent REF may
      // then come at the boundary after it, before this instruction.
      times.push_back(last_cmd_cycle);
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int r = 0; r < num_ranks; r++) begin
          if (!i.sc_mask[sc] || !i.rank_mask[r]) continue;
          foreach (target_times[sc][r][n]) begin
            if (target_times[sc][r][n] > last_cmd_cycle) times.push_back(target_times[sc][r][n]);
          end
        end
      end
      times.push_back(cycle);
      times.sort();
      quiet_end = NEVER;
      for (int n = 0; n + 1 < times.size() && quiet_end == NEVER; n++) begin
        if (times[n+1] - times[n] >= int'(i.wait_cycles)) quiet_end = times[n] + int'(i.wait_cycles);
      end
      if (quiet_end == NEVER) begin
        error($sformatf("entry %0d issued with no %0d quiet cycles on the targets of wait %0d",
                        next, i.wait_cycles, k));
      end else begin
        latest = imax(latest, quiet_end);
      end
    end
    if (!preempt_test || last_instr < (seq_kind == SEQ_SPEED ? SPEED_ENTRY : COLD_ENTRY)) return;
    if (extra_last > last_cmd_cycle) latest = imax(latest, extra_last);
    if (cycle > latest + RESUME_SLACK) begin
      error($sformatf("entry %0d issued %0d cycles after the end of the waits and pre-emptions",
                      next, cycle - latest));
    end
  endfunction

  function automatic int targets();
    return (awake_targets < 0) ? 0 : awake_targets;
  endfunction

  // The refresh step of a speed change leaves out ranks at the pull-in limit, and every rank in
  // timing-safe mode.
  function automatic int refresh_targets();
    return ts_en ? 0 : targets() - floor_targets;
  endfunction

  // a quiesce command from the sequencer; while the queues drain only needed ranks are woken
  function automatic void check_quiesce_cmd(int sc, tmc_phy_cmd_t c);
    int r;
    r = int'(c.rank);
    if (pre_count + ref_count + sre_count + srx_count + pdx_count == 0 && !model_idle()) begin
      if (!(c.cmd == CMD_PDX && (pending[sc][r] || wake[sc][r] || seq_cfg.sr_req[r])
            || c.cmd == CMD_SRX && pending[sc][r])) begin
        error($sformatf("%s before the queues drained", c.cmd.name()));
      end
      return;
    end
    if (c.cmd == CMD_PREAB && awake_targets < 0) begin
      awake_targets = count_not_sr();
      for (int s = 0; s < NUM_SC; s++)
      for (int k = 0; k < num_ranks; k++) if (pwr_m[s][k] != PWR_SR && floor_m[s][k]) floor_targets++;
    end
    case (c.cmd)
      CMD_PDX: begin
        if (pre_count != 0) error("PDX after the precharge step");
        pdx_count++;
      end
      CMD_SRX: begin
        if (seq_kind == SEQ_SPEED ? copies != 1
            : (!(seq_kind inside {SEQ_COLD, SEQ_DRESET}) || pre_count != 0)) begin
          error("SRX out of order");
        end
        srx_count++;
      end
      CMD_PREAB: begin
        if (ref_count != 0 || sre_count != 0 || seq_kind == SEQ_NONE) error("PREab out of order");
        pre_count++;
      end
      CMD_REFAB: begin
        if (seq_kind != SEQ_SPEED || pre_count != targets()) error("REFab out of order");
        if (ts_en) error("quiesce REFab in timing-safe mode, where the cadence refreshes");
        if (floor_m[sc][r]) error($sformatf("REFab to %0d.%0d at the pull-in limit", sc, r));
        ref_count++;
      end
      CMD_SRE: begin
        if (seq_kind != SEQ_SPEED || ref_count != refresh_targets()) begin
          error("SRE out of order");
        end
        if (sc_obligation(sc) || !rank_quiet(sc, int'(c.rank))) error("SRE under an obligation");
        sre_count++;
      end
      default: error($sformatf("%s from the sequencer while quiescing", c.cmd.name()));
    endcase
  endfunction

  // an automatic power command in normal operation
  function automatic void check_power_cmd(int sc, tmc_phy_cmd_t c);
    int r;
    r = int'(c.rank);
    case (c.cmd)
      CMD_PDE: begin
        // An obligation of the subchannel withdraws the request as it is presented, a cycle
        // after the decision, and drops it at the issue stage.
        if (!pd_on_prev[1] || sr_req_prev[1][r] || pending_prev[1][sc][r] || wake_prev[1][sc][r]
            || obligation_prev[0][sc] || pending[sc][r] || sc_obligation(sc)
            || !rank_quiet(sc, r)) begin
          error($sformatf("PDE to %0d.%0d while the rank is not idle", sc, r));
        end
        if (debt_prev[1][sc][r] || window_prev[1][sc]) begin
          error($sformatf("PDE to %0d.%0d decided with debt above zero or inside a window", sc,
                          r));
        end
        if (idle_prev[sc][r] < pd_idle + 1) begin
          error($sformatf("PDE to %0d.%0d after %0d idle cycles, programmed %0d", sc, r,
                          idle_prev[sc][r], pd_idle));
        end
      end
      CMD_SRE: begin
        if (!sr_req_prev[1][r] || obligation_prev[1][sc] || sc_obligation(sc)
            || !rank_quiet(sc, r)) begin
          error($sformatf("SRE to %0d.%0d without request or under an obligation", sc, r));
        end
        if (window_prev[1][sc]) error($sformatf("SRE to %0d.%0d decided inside a window", sc, r));
      end
      CMD_SRX: begin
        if (sr_req_prev[1][r]) error("SRX while self-refresh is requested");
        if (!ts_en && window_prev[1][sc]) begin
          error($sformatf("SRX to %0d.%0d decided inside a window", sc, r));
        end
      end
      CMD_PDX: if (cycle - wake_last_at[sc][r] > 3) error("PDX with no need to wake");
      default: error($sformatf("%s from the sequencer in normal operation", c.cmd.name()));
    endcase
  endfunction

  // inputs of this cycle: traffic, Alerts, refresh needs, returns and acknowledges
  task automatic drive_inputs();
    if (preempt_test && seq_kind == SEQ_APPLY && cycle == seq_start + 3 && !fired[7]) begin
      fired[7]  = 1'b1;
      inject_at = cycle;
      inject_sc = 0;
    end
    if (preempt_test && cycle == inject_at) begin
      for (int r = 0; r < num_ranks; r++) begin
        if (preempt_ref) begin
          if (pwr_m[inject_sc][r] == PWR_AWAKE && urgent_at[inject_sc][r] == NEVER) begin
            urgent_at[inject_sc][r] = cycle;
            urgents++;
          end
        end else if (pwr_m[inject_sc][r] != PWR_SR && obligation_at[inject_sc][r] == NEVER) begin
          obligation_at[inject_sc][r] = cycle;
          preempts++;
        end
      end
    end
    // With both, the REFs of both subchannels fall urgent as the RFMab fall due. The RFMab go
    // first, and the REFab of a rank then waits out tRFM, so the REFs are still urgent when the
    // obligations close. The other subchannel has an urgent REF and no obligation.
    if (preempt_both && cycle == inject_at + rfm_delay) begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int r = 0; r < num_ranks; r++) begin
          if (pwr_m[sc][r] == PWR_AWAKE && urgent_at[sc][r] == NEVER) begin
            urgent_at[sc][r] = cycle;
            urgents++;
          end
        end
      end
    end

    // A REF reaches the postponement limit at any time after the first cold start, also while
    // a program runs.
    if (first_done) begin
      if (rnd_below(1000) < urgent_permil) begin
        int sc;
        int r;
        sc = rnd_below(NUM_SC);
        r  = rnd_below(num_ranks);
        if (pwr_m[sc][r] == PWR_AWAKE && urgent_at[sc][r] == NEVER) begin
          urgent_at[sc][r] = cycle;
          urgents++;
        end
      end
    end

    // The PRAC manager drops every obligation of a subchannel whose DRAM reset is asserted and
    // opens none for an Alert meanwhile. An Alert right after the reset opens one as usual.
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (!dram_reset_n_hold[sc]) begin
        if (rnd_below(1000) < reset_alert_permil) reset_drops++;
        for (int r = 0; r < MAX_RANKS; r++) obligation_at[sc][r] = NEVER;
      end else if (!prev_reset_hold[sc] && reset_alert_permil > 0) begin
        if (rnd_below(2) == 0) begin
          for (int r = 0; r < num_ranks; r++) begin
            if (pwr_m[sc][r] != PWR_SR && obligation_at[sc][r] == NEVER) begin
              obligation_at[sc][r] = cycle;
              preempts++;
            end
          end
        end
      end
    end
    // Host inserts stop while the host hold is high. Every draw stays out of && chains, because
    // expression coverage evaluates each term of a chain and would draw more often.
    if (!host_hold && traffic_pct > 0 && (cycle % 600) < 300) begin
      if (rnd_below(100) < traffic_pct) begin
        int sc;
        int r;
        sc = rnd_below(NUM_SC);
        r  = rnd_below(num_ranks);
        if (entries[sc][r] < 6) entries[sc][r]++;
      end
    end
    if (first_done && seq_own == '0) begin
      // An Alert needs a rank whose quiet time still runs, and it obligates every rank of the
      // subchannel that is not in self-refresh.
      if (rnd_below(1000) < alert_permil) begin
        int sc;
        bit busy;
        sc   = rnd_below(NUM_SC);
        busy = 1'b0;
        for (int r = 0; r < num_ranks; r++) if (!rank_quiet(sc, r)) busy = 1'b1;
        for (int r = 0; r < num_ranks; r++) begin
          if (busy && pwr_m[sc][r] != PWR_SR && obligation_at[sc][r] == NEVER) begin
            obligation_at[sc][r] = cycle;
          end
        end
      end
      // Random REFs stand for the engine's opportunistic refresh, which it asks for only while
      // the rank has no queued request, and which the pull-in limit spaces out. REFs due by
      // debt come from the urgent draw.
      if (rnd_below(1000) < refresh_permil) begin
        int sc;
        int r;
        sc = rnd_below(NUM_SC);
        r  = rnd_below(num_ranks);
        if (pwr_m[sc][r] != PWR_SR && entries[sc][r] == 0
            && cycle - last_ref_at[sc][r] >= OPP_REF_GAP) begin
          refresh_want[sc][r] = 1'b1;
        end
      end
    end

    // Staggered refresh: B rank 1, A rank 1, B rank 0 and A rank 0 fall urgent in turn, and no
    // REF is due on a subchannel whose DRAM reset is held.
    if (stagger_period > 0) begin
      for (int k = 0; k < 4; k++) begin
        int sc;
        int r;
        int at;
        sc = (k % 2 == 0) ? 1 : 0;
        r  = (k < 2) ? 1 : 0;
        at = (num_ranks == 2) ? k * stagger_period / 4 : (k - 2) * stagger_period / 2;
        if (cycle % stagger_period == at && present(r) && dram_reset_n_hold[sc]
            && pwr_m[sc][r] == PWR_AWAKE && urgent_at[sc][r] == NEVER) begin
          urgent_at[sc][r] = cycle;
          urgents++;
        end
      end
    end

    // Timing-safe windows. The cadence asks for one RFMab and one REFab per awake rank inside
    // each window and wakes ranks in power-down.
    if (ts_period > 0) begin
      bit high;
      high = cycle >= TS_START && (cycle - TS_START) % ts_period < ts_len;
      if (high && (cycle - TS_START) % ts_period == 0) begin
        ts_rise = cycle;
        ts_last = cycle + ts_len - 1;
        ts_windows++;
      end
      for (int sc = 0; sc < NUM_SC; sc++) ts_window[sc] = high;
      if (high && (cycle - TS_START) % ts_period == 0) ts_point = cycle + TS_SEQ_AHEAD + CAD_RFM_AT;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        srx_allowed[sc] = cycle == ts_point - 4 || cycle == ts_point - 3;
        if (cycle == ts_point - 2) begin
          for (int r = 0; r < MAX_RANKS; r++) ts_asleep[sc][r] = pwr_m[sc][r] == PWR_SR;
        end
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int r = 0; r < num_ranks; r++) begin
          if (cycle == ts_rise + TS_SEQ_AHEAD + CAD_RFM_AT + r && pwr_m[sc][r] == PWR_AWAKE
              && !ts_asleep[sc][r]) begin
            cad_want[sc][r] = 1'b1;
            cad_ref[sc][r]  = 1'b0;
          end
          if (cycle == ts_rise + TS_SEQ_AHEAD + CAD_REF_AT + r && pwr_m[sc][r] == PWR_AWAKE
              && !ts_asleep[sc][r] && !cad_want[sc][r]) begin
            cad_want[sc][r] = 1'b1;
            cad_ref[sc][r]  = 1'b1;
          end
          if (pwr_m[sc][r] == PWR_SR) cad_want[sc][r] = 1'b0;
        end
      end
      if (high && host_hold && seq_kind != SEQ_NONE) ts_paused++;
    end

    if (debt_permil > 0 && rnd_below(1000) < debt_permil) begin
      int sc;
      int r;
      sc = rnd_below(NUM_SC);
      r  = rnd_below(num_ranks);
      debt_due[sc][r] = !debt_due[sc][r];
    end

    for (int sc = 0; sc < NUM_SC; sc++) begin
      idle[sc]    = 1'b1;
      settled[sc] = cycle >= settle_until[sc] && !issue[sc][0].cmd.valid
        && !issue[sc][1].cmd.valid;
      for (int r = 0; r < MAX_RANKS; r++) begin
        pending[sc][r]    = entries[sc][r] != 0;
        obligation[sc][r] = obligation_at[sc][r] != NEVER;
        ref_urgent[sc][r] = urgent_at[sc][r] != NEVER;
        wake[sc][r]       = pwr_m[sc][r] == PWR_PD
          && (obligation[sc][r] || refresh_want[sc][r] || ref_urgent[sc][r] || ts_free_slots());
        quiet[sc][r]      = rank_quiet(sc, r);
        ref_floor[sc][r]  = floor_m[sc][r];
        if (pending[sc][r]) idle[sc] = 1'b0;
      end
      mrr_valid[sc] = 1'b0;
      mrr_data[sc]  = 'x;
      if (mrr_due[sc].size() != 0 && mrr_due[sc][0] == cycle) begin
        void'(mrr_due[sc].pop_front());
        mrr_valid[sc] = 1'b1;
        mrr_data[sc]  = mrr_value[sc].pop_front();
      end
      if (clk_chg_req[sc]) begin
        clk_chg_ack[sc] = ack_delay[sc] == 0;
        if (ack_delay[sc] != 0) ack_delay[sc]--;
      end else begin
        clk_chg_ack[sc] = 1'b0;
        ack_delay[sc]   = 1 + rnd_below(15);
      end
    end
  endtask

  // the two slots of each subchannel: the registered sequencer request wins, then the other
  // maintenance source unless the sequencer owns the slot, then a host ACT; the column slot
  // serves the host. As the issue stage does, a sequencer command is not granted again for the
  // two cycles in which its request can still show it.
  task automatic issue_cycle();
    slots   = '0;
    seq_ack = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      tmc_maint_req_t q;
      tmc_phy_cmd_t   row;
      tmc_phy_cmd_t   col;
      int             drained;
      row          = '0;
      col          = '0;
      slot_seq[sc] = 1'b0;
      q            = seq_maint_r[sc];
      if (q.valid) begin
        if (!(q.cmd inside {CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX, CMD_PREAB, CMD_REFAB, CMD_MRW,
                            CMD_MRR, CMD_MPC}) || !present(int'(q.rank))) begin
          error($sformatf("sequencer request %s to rank %0d", q.cmd.name(), q.rank));
        end
        if (!(grant_hold[sc] > 0 && q.cmd == grant_cmd[sc] && q.rank == grant_rank[sc])
            && !(q.cmd == CMD_PDE && (pending[sc][q.rank] || |obligation[sc]))
            && !(q.cmd == CMD_SRE && |obligation[sc])) begin
          row = try_maint(sc, q);
        end
        slot_seq[sc] = row.valid && row.cmd == q.cmd;
        seq_ack[sc]  = slot_seq[sc];
        if (grant_hold[sc] > 0) grant_hold[sc]--;
        if (slot_seq[sc]) begin
          grant_hold[sc] = 2;
          grant_cmd[sc]  = q.cmd;
          grant_rank[sc] = q.rank;
        end
      end else begin
        if (grant_hold[sc] > 0) grant_hold[sc]--;
        q   = stub_request(sc);
        row = try_maint(sc, q);
      end
      drained = (q.valid && (q.drain || q.block_act)) ? int'(q.rank) : -1;

      if (!row.valid) begin
        for (int r = 0; r < num_ranks && !row.valid; r++) begin
          if (entries[sc][r] != 0 && !open_m[sc][r] && r != drained && legal(sc, r, CMD_ACT)
              && obligation_at[sc][r] == NEVER && !ts_free_slots()) begin
            row = make_cmd(CMD_ACT, r, 0, 0);
          end
        end
      end
      for (int r = 0; r < num_ranks && !col.valid; r++) begin
        if (entries[sc][r] != 0 && open_m[sc][r] && pwr_m[sc][r] == PWR_AWAKE
            && !(row.valid && int'(row.rank) == r)) begin
          col = make_cmd(rnd_below(2) ? CMD_RD : CMD_WR, r, 0, 0);
          entries[sc][r]--;
        end
      end
      slots[sc][0].cmd = col;
      slots[sc][1].cmd = row;
      slot_cmd[sc][0] = col;
      slot_cmd[sc][1] = row;
    end
  endtask

  // Pre-emption points of the directed test, each taken once: the boundary after entry 4, inside
  // the quiet wait after entry 6 and the plain wait after entry 8, the precharge, SRE and SRX
  // steps of a speed change and the boundary after the first instruction of its program.
  function automatic void trigger(int sc, tmc_phy_cmd_t c);
    int point;
    int delay;
    int target;
    point  = -1;
    delay  = 1;
    target = sc;
    if (c.cmd inside {CMD_MRW, CMD_MRR, CMD_MPC}) begin
      if (last_instr == 4 && instr_left[4] == 0) begin
        point  = 0;
        target = 1;
      end
      if (last_instr == 6 && instr_left[6] == 0) begin
        point  = 1;
        delay  = 8;
        target = 0;
      end
      if (last_instr == 8 && instr_left[8] == 0) begin
        point  = 2;
        delay  = 8;
        target = 1;
      end
      if (last_instr == SPEED_ENTRY && instr_left[SPEED_ENTRY] == 0) begin
        point  = 6;
        target = 1 - sc;
      end
    end else if (seq_kind == SEQ_SPEED) begin
      if (c.cmd == CMD_PREAB) point = 3;
      if (c.cmd == CMD_SRE) begin
        point  = 4;
        target = (num_ranks == 2) ? sc : 1 - sc;
      end
      if (c.cmd == CMD_SRX && copies == 1) point = 5;
    end
    if (point < 0 || fired[point]) return;
    fired[point] = 1'b1;
    inject_at    = cycle + delay;
    inject_sc    = target;
  endfunction

  // checks on the commands of this cycle, then their effects on the model
  function automatic void record_cycle();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        tmc_phy_cmd_t c;
        c = slot_cmd[sc][s];
        if (!c.valid) continue;
        if (cycle - copy_cycle < COPY_QUIET_CYCLES) begin
          error($sformatf("%s %0d cycles after the timing set copy", c.cmd.name(),
                          cycle - copy_cycle));
        end
        // In timing-safe mode every SRX goes in the two cycles before the cadence's first slot.
        if (s == 1 && slot_seq[sc] && ts_en && c.cmd == CMD_SRX) begin
          if (!ts_srx_slot()) begin
            error($sformatf("SRX to %0d.%0d in timing-safe mode outside its two cycles", sc,
                            c.rank));
          end
          srx_in_window++;
        end
        if (s == 1 && slot_seq[sc] && ts_no_entry() && !(c.cmd == CMD_PDX
                                                          || c.cmd == CMD_SRX && ts_srx_slot()))
        begin
          error($sformatf("sequencer %s to %0d.%0d inside a timing-safe window", c.cmd.name(), sc,
                          c.rank));
        end
        if (s == 1 && slot_seq[sc]) begin
          if (c.cmd inside {CMD_MRW, CMD_MRR, CMD_MPC}) begin
            if (!host_hold || seq_kind == SEQ_NONE) error("program command in normal operation");
            else check_program_cmd(sc, c);
          end else if (prev_hold) begin
            if (seq_kind == SEQ_NONE) error("sequencer command with no sequence");
            else check_quiesce_cmd(sc, c);
          end else begin
            check_power_cmd(sc, c);
          end
          if (preempt_test) trigger(sc, c);
        end else if (host_hold && seq_kind != SEQ_NONE) begin
          extra_last = imax(extra_last, cycle + ((c.cmd == CMD_REFAB) ? t_rfc : t_rfm));
        end
        target_last[sc][int'(c.rank)] = cycle;
        target_times[sc][int'(c.rank)].push_back(cycle);
      end
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int s = 0; s < NUM_SLOTS; s++) if (slot_cmd[sc][s].valid) apply(sc, slot_cmd[sc][s]);
    end
  endfunction

  // idle runs, obligation ages and the liveness of the power requests
  function automatic void age_cycle();
    int sleep_limit;
    int pd_limit;
    sleep_limit = t_ras + t_rp + t_quiet + t_rfc + t_pden + 24;
    pd_limit    = pd_idle + t_rfc + t_pden + t_rp + t_ras + t_quiet + 16;
    if (ts_period > 0) begin
      sleep_limit += ts_period + ts_len + t_rfc + t_rfm;
      pd_limit    += ts_len + t_rfc + t_rfm;
    end
    window_prev[1]     = window_prev[0];
    debt_prev[1]       = debt_prev[0];
    for (int sc = 0; sc < NUM_SC; sc++) begin
      window_prev[0][sc] = ts_window[sc];
      for (int r = 0; r < MAX_RANKS; r++) debt_prev[0][sc][r] = debt_due[sc][r];
    end
    pd_on_prev[1]      = pd_on_prev[0];
    sr_req_prev[1]     = sr_req_prev[0];
    obligation_prev[1] = obligation_prev[0];
    pending_prev[1]    = pending_prev[0];
    wake_prev[1]       = wake_prev[0];
    pd_on_prev[0]      = seq_cfg.pd_en;
    sr_req_prev[0]     = seq_cfg.sr_req;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      obligation_prev[0][sc] = |obligation[sc];
      for (int r = 0; r < MAX_RANKS; r++) begin
        pending_prev[0][sc][r] = pending[sc][r];
        wake_prev[0][sc][r]    = wake[sc][r];
        idle_prev[sc][r]       = idle_run[sc][r];
      end
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < num_ranks; r++) begin
        bit awake_before;
        bit idle_cond;
        bit wake_cond;
        bit sleep_cond;
        awake_before = pwr_m[sc][r] == PWR_AWAKE || slot_cmd[sc][1].valid
          && int'(slot_cmd[sc][1].rank) == r && slot_cmd[sc][1].cmd inside {CMD_PDE, CMD_SRE};
        idle_cond = !host_hold && pd_on && awake_before && !seq_cfg.sr_req[r] && !pending[sc][r]
          && !wake[sc][r] && !obligation[sc][r] && quiet[sc][r] && !debt_due[sc][r]
          && !ts_window[sc];
        if (!host_hold && pd_on && awake_before && debt_due[sc][r]) debt_blocked++;
        idle_run[sc][r] = idle_cond ? idle_run[sc][r] + 1 : 0;
        if (idle_run[sc][r] > pd_limit && pwr_m[sc][r] == PWR_AWAKE) begin
          error($sformatf("rank %0d.%0d idle for %0d cycles without PDE", sc, r, idle_run[sc][r]));
          idle_run[sc][r] = 0;
        end

        wake_cond = pwr_m[sc][r] == PWR_PD
          && (pending[sc][r] || wake[sc][r] || seq_cfg.sr_req[r]);
        if (wake_cond) wake_last_at[sc][r] = cycle;
        if (!wake_cond || host_hold) wake_want_at[sc][r] = NEVER;
        else if (wake_want_at[sc][r] == NEVER) wake_want_at[sc][r] = cycle;
        if (wake_want_at[sc][r] != NEVER && cycle - wake_want_at[sc][r] > WAKE_LIMIT + t_cpded) begin
          error($sformatf("rank %0d.%0d needed but left in power-down", sc, r));
          wake_want_at[sc][r] = NEVER;
        end

        sleep_cond = !host_hold && (seq_cfg.sr_req[r] ? pwr_m[sc][r] != PWR_SR && !sc_obligation(
            sc) : pwr_m[sc][r] == PWR_SR);
        if (!sleep_cond) sleep_want_at[sc][r] = NEVER;
        else if (sleep_want_at[sc][r] == NEVER) sleep_want_at[sc][r] = cycle;
        if (sleep_want_at[sc][r] != NEVER && cycle - sleep_want_at[sc][r] > sleep_limit) begin
          error($sformatf("rank %0d.%0d self-refresh request not served", sc, r));
          sleep_want_at[sc][r] = NEVER;
        end

        // An urgent REF waits for the end of a quiet wait, which an RFMab may restart once.
        if (urgent_at[sc][r] != NEVER && pwr_m[sc][r] == PWR_AWAKE
            && cycle - urgent_at[sc][r] > OBLIGATION_LIMIT + 2 * t_rfc + t_xp + 2 * quiet_max) begin
          error($sformatf("REF of rank %0d.%0d urgent for %0d cycles", sc, r,
                          cycle - urgent_at[sc][r]));
          urgent_at[sc][r] = NEVER;
        end
        if (obligation_at[sc][r] != NEVER
            && cycle - obligation_at[sc][r] > OBLIGATION_LIMIT + t_rfc + t_xp) begin
          error($sformatf("obligation of rank %0d.%0d open for %0d cycles", sc, r,
                          cycle - obligation_at[sc][r]));
          obligation_at[sc][r] = NEVER;
        end
      end
    end
    if (mrr_clear_next) mrr_valid_m = 1'b0;
    mrr_clear_next = 1'b0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (slot_seq[sc] && slot_cmd[sc][1].cmd == CMD_MRR) mrr_clear_next = 1'b1;
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (mrr_valid[sc]) begin
        mrr_shown[sc] = mrr_data[sc];
        mrr_valid_m   = 1'b1;
      end
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      prev_pause[sc]      = ts_window[sc] || (prev_pause[sc] && (!settled[sc] || |obligation
                                                                 || sc_urgent_dut(sc)));
      prev_yield[sc]      = seq_yield[sc];
      prev_obligation[sc] = |obligation[sc];
      prev_urgent[sc]     = 1'b0;
      for (int r = 0; r < num_ranks; r++) begin
        if (ref_urgent[sc][r] && pwr_dut[sc][r] == PWR_AWAKE) prev_urgent[sc] = 1'b1;
      end
    end
    pwr_dut = pwr_lag;
    pwr_lag = pwr_m;
    rejected_expect = rejected_next;
    prev_hold       = host_hold;
    prev_req        = clk_chg_req;
    prev_ack        = clk_chg_ack;
    prev_reset_hold = dram_reset_n_hold;
  endfunction

  // the timings of the model, small enough for short tests, varied by seed
  task automatic set_timing();
    t_mrw   = 2 + rnd_below(3);
    t_mrd   = 3 + rnd_below(4);
    t_mrr   = 2 + rnd_below(3);
    t_xp    = 1 + rnd_below(3);
    t_xs    = 8 + rnd_below(20);
    t_cpded = 1 + rnd_below(2);
    t_rfc   = 6 + rnd_below(20);
    t_rfm   = 4 + rnd_below(10);
    t_rp    = 2 + rnd_below(6);
    t_ras   = 3 + rnd_below(6);
    t_quiet = 2 + rnd_below(8);
    t_pden  = 2 + rnd_below(10);
  endtask

  task automatic do_reset(int cycles);
    issue       = '0;
    slots       = '0;
    seq_ack     = '0;
    seq_maint_r = '0;
    seq_own_r   = '0;
    seq_yield_r = '0;
    for (int sc = 0; sc < NUM_SC; sc++) grant_hold[sc] = 0;
    mrr_clear_next   = 1'b0;
    dram_reset_reg_n = '1;
    parked           = 1'b0;
    seq_cfg.cold_start   = 1'b0;
    seq_cfg.speed_change = 1'b0;
    seq_cfg.shadow_apply = 1'b0;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    clear_model();
    pwr_dut         = pwr_m;
    pwr_lag         = pwr_m;
    prev_hold       = 1'b1;
    prev_req        = '0;
    prev_ack        = '0;
    prev_reset_hold = '1;
    for (int sc = 0; sc < NUM_SC; sc++) mrr_shown[sc] = '0;
    mrr_valid_m = 1'b0;
    rejected_expect = 1'b0;
    rejected_next   = 1'b0;
    sequences_started = sequences_done;
  endtask

  initial begin
    int field;
    if (!$value$plusargs("test=%s", test_name)) test_name = "prog";
    if (!$value$plusargs("ranks=%d", num_ranks)) num_ranks = 2;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 3000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pd_idle=%d", pd_idle)) pd_idle = 20;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("dreset_at=%d", dreset_at)) dreset_at = -1;
    if (!$value$plusargs("dreset_len=%d", dreset_len)) dreset_len = 40;
    if (!$value$plusargs("dreset_mask=%d", dreset_mask)) dreset_mask = 3;
    parked    = 1'b0;
    parked_at = NEVER;
    parks     = 0;
    parked_cycles = 0;
    if (seed == 0) seed = 1;
    trace = $test$plusargs("trace");
    pulse_all = $test$plusargs("pulse_all");
    stray_pulses = $test$plusargs("stray_pulses");
    $display("test %s, %0d rank(s), seed %0d", test_name, num_ranks, seed);

    set_timing();
    cfg           = '0;
    cfg.two_ranks = num_ranks == 2;
    dram_reset_reg_n = '1;
    tim           = '0;
    seq_cfg       = '0;
    seq_cfg.cold_entry  = SEQ_IDX_W'(COLD_ENTRY);
    seq_cfg.speed_entry = SEQ_IDX_W'(SPEED_ENTRY);
    seq_cfg.pd_idle     = 16'(pd_idle);
    traffic_pct    = 0;
    alert_permil   = 0;
    refresh_permil = 0;
    floor_pct      = 0;
    urgent_permil  = 0;
    reset_alert_permil = 0;
    urgents        = 0;
    rejects        = 0;
    reset_drops    = 0;
    rejected_expect = 1'b0;
    rejected_next  = 1'b0;
    pd_on          = 1'b0;
    sr_toggle      = 1'b0;
    reset_in_prog  = 1'b0;
    errors         = 0;
    sequences_done = 0;
    sequences_started = 0;
    clk_chg_ack    = '0;
    rfm_delay    = 0;
    preempt_test = test_name inside {"preempt", "preempt_ref", "preempt_both"};
    preempt_ref  = test_name == "preempt_ref";
    preempt_both = test_name == "preempt_both";
    wait_ref_yields = 0;
    cross_ref_yields = 0;
    prev_yield   = '{default: 1'b0};
    inject_at    = NEVER;
    inject_sc    = 0;
    preempts     = 0;
    foreach (fired[k]) fired[k] = 1'b0;
    case (test_name)
      "prog_random": load_random_program(1'b0);
      "prog_full":   load_random_program(1'b1);
      "preempt", "preempt_ref", "preempt_both": load_preempt_programs();
      default:       load_fixed_programs();
    endcase
    if (test_name == "reset_prog") reset_in_prog = 1'b1;
    quiet_max = 0;
    for (int i = 0; i < SEQ_DEPTH; i++) begin
      if (prog[i].op == SEQ_WAIT && prog[i].sc_mask != '0 && int'(prog[i].wait_cycles) > quiet_max)
        quiet_max = int'(prog[i].wait_cycles);
    end
    if (test_name inside {"power", "selfref", "speed", "apply", "cold_rerun", "preempt",
                          "preempt_ref", "preempt_both", "reset_alerts"}) begin
      traffic_pct    = 35;
      alert_permil   = 6;
      refresh_permil = 4;
      pd_on          = 1'b1;
    end
    // The RFMab of a pre-emption goes out some cycles late, as after a drain, so that a wait
    // that stopped counting would end visibly late.
    if (preempt_test) begin
      alert_permil = 0;
      rfm_delay    = 12;
      pulse_cycle  = '{1500, 3000};
      pulse_kind   = '{SEQ_SPEED, SEQ_APPLY};
    end
    if (test_name inside {"selfref", "speed", "cold_rerun"}) sr_toggle = 1'b1;
    if (test_name == "speed") begin
      pulse_cycle = '{1500, 4000};
      pulse_kind  = '{SEQ_SPEED, SEQ_SPEED};
    end
    if (test_name == "apply") begin
      pulse_cycle = '{1100, 2300, 3500};
      pulse_kind  = '{SEQ_APPLY, SEQ_APPLY, SEQ_APPLY};
    end
    if (test_name == "cold_rerun") begin
      pulse_cycle = '{1800};
      pulse_kind  = '{SEQ_COLD};
    end
    // The program of a bring-up with refresh enabled before the cold start: MPC to every rank, a
    // DRAM reset of A alone, a plain wait that lets every rank reach the postponement limit and
    // an MRW to every rank.
    if (test_name == "stagger") begin
      prog[COLD_ENTRY]     = instr(SEQ_MPC, 3, 3, 0, 8'h05, 0);
      prog[COLD_ENTRY + 1] = instr(SEQ_RESET, 1, 0, 0, 0, 12);
      prog[COLD_ENTRY + 2] = instr(SEQ_WAIT, 0, 0, 0, 0, 300);
      prog[COLD_ENTRY + 3] = instr(SEQ_MRW, 3, 3, 8'h0D, 8'h5A, 0);
      prog[COLD_ENTRY + 4] = instr(SEQ_END, 0, 0, 0, 0, 0);
    end
    // Every kind of sequence under timing-safe windows, with power-down and self-refresh
    if (test_name == "ts") begin
      traffic_pct    = 35;
      refresh_permil = 0;
      pd_on          = 1'b1;
      sr_toggle      = 1'b1;
      pulse_cycle    = '{1250, 2450, 3650, 4850, 6050};
      pulse_kind     = '{SEQ_SPEED, SEQ_APPLY, SEQ_COLD, SEQ_SPEED, SEQ_APPLY};
    end
    // cold restarts whose programs hold the DRAM reset long enough for Alerts inside it
    if (test_name == "reset_alerts") begin
      prog[2]            = instr(SEQ_RESET, 3, 0, 0, 0, 30);
      pulse_cycle        = '{1200, 2400, 3600};
      pulse_kind         = '{SEQ_COLD, SEQ_COLD, SEQ_COLD};
      reset_alert_permil = 200;
    end
    if ($value$plusargs("traffic=%d", field)) traffic_pct = field;
    if ($value$plusargs("alerts=%d", field)) alert_permil = field;
    if ($value$plusargs("refresh=%d", field)) refresh_permil = field;
    if ($value$plusargs("floor=%d", field)) floor_pct = field;
    if ($value$plusargs("urgent=%d", field)) urgent_permil = field;
    if (!$value$plusargs("stray_rate=%d", stray_rate)) stray_rate = 40;
    if (!$value$plusargs("stagger=%d", stagger_period)) stagger_period = 0;
    if (!$value$plusargs("ts_period=%d", ts_period)) ts_period = 0;
    if (!$value$plusargs("ts_len=%d", ts_len)) ts_len = 40;
    if (!$value$plusargs("debt=%d", debt_permil)) debt_permil = 0;
    if ($value$plusargs("t_rfc=%d", field)) t_rfc = field;
    ts_rise      = NEVER;
    ts_last      = NEVER;
    ts_point     = NEVER;
    ts_asleep    = '{default: 1'b0};
    srx_in_window = 0;
    ts_en        = ts_period > 0;
    ts_windows   = 0;
    cad_issued   = 0;
    ts_paused    = 0;
    debt_blocked = 0;
    cad_want     = '{default: 1'b0};
    cad_ref      = '{default: 1'b0};
    window_prev  = '{default: 1'b0};
    debt_prev    = '{default: 1'b0};
    prev_pause   = '{default: 1'b0};

    do_reset(4);
    cycle = 0;
    while (cycle < num_cycles) begin
      // the cold start comes in the first cycle after every reset
      seq_cfg.cold_start   = 1'b0;
      seq_cfg.speed_change = 1'b0;
      seq_cfg.shadow_apply = 1'b0;
      if (cycle == 0) begin
        start_sequence(SEQ_COLD);
        seq_cfg.speed_change = pulse_all;
        seq_cfg.shadow_apply = pulse_all;
      end

      // pulses while a sequence runs are dropped
      if (first_done && host_hold && stray_pulses) begin
        if (rnd_below(stray_rate) == 0) begin
          seq_cfg.cold_start   = rnd_below(2);
          seq_cfg.speed_change = rnd_below(2);
          seq_cfg.shadow_apply = rnd_below(2);
        end
      end
      if (first_done) begin
        seq_cfg.pd_en = pd_on;
        // Draws alternate between asking at least one present rank to enter and at least one
        // to leave, because free draws left some one-rank runs without an SRE or an SRX.
        if (sr_toggle && cycle % 400 == 0) begin
          seq_cfg.sr_req = MAX_RANKS'(rnd_below(4));
          if (cycle % 800 == 0 && (seq_cfg.sr_req & present_ranks()) == '0) begin
            seq_cfg.sr_req[rnd_below(num_ranks)] = 1'b1;
          end
          if (cycle % 800 == 400 && (seq_cfg.sr_req & present_ranks()) == present_ranks()) begin
            seq_cfg.sr_req[rnd_below(num_ranks)] = 1'b0;
          end
        end
        if (pulse_cycle.size() != 0 && cycle >= pulse_cycle[0] && !host_hold
            && seq_kind == SEQ_NONE) begin
          void'(pulse_cycle.pop_front());
          start_sequence(pulse_kind.pop_front());
        end
      end
      if (dreset_at >= 0 && first_done && cycle >= dreset_at && !host_hold
          && seq_kind == SEQ_NONE) begin
        dreset_at        = -1;
        dram_reset_reg_n = ~NUM_SC'(dreset_mask);
        clear_tracking();
        seq_kind  = SEQ_DRESET;
        seq_start = cycle;
      end
      if (parked && cycle == parked_at + dreset_len / 2) begin
        seq_cfg.cold_start = 1'b1;
      end
      if (parked && cycle == parked_at + dreset_len) begin
        dram_reset_reg_n = '1;
        start_sequence(SEQ_COLD);
      end
      if (pulse_cycle.size() != 0 && cycle >= pulse_cycle[0] + 1500) begin
        error("pulse could not be given");
        void'(pulse_cycle.pop_front());
        void'(pulse_kind.pop_front());
      end

      // The pulses a sequence does not take are reported in the next cycle.
      begin
        bit [2:0] pulses;
        pulses = {seq_cfg.shadow_apply, seq_cfg.speed_change, seq_cfg.cold_start};
        if (cycle == 0) rejected_next = |pulses[2:1];
        else if (parked) rejected_next = (dram_reset_reg_n == '1) ? |pulses[2:1] : |pulses;
        else if (!host_hold) rejected_next = $countones(pulses) > 1;
        else rejected_next = |pulses;
      end

      drive_inputs();
      #1;
      check_outputs();
      if (cycle == 0 && (seq_maint[0].valid || seq_maint[1].valid)) begin
        error("request in the first cycle after reset");
      end
      issue_cycle();
      if (trace) begin
        for (int sc = 0; sc < NUM_SC; sc++) begin
          if (seq_maint[sc].valid || slot_cmd[sc][1].valid || host_hold && cycle % 50 == 0) begin
            $display("%0d sc%0d hold %b own %b req %s.%0d slot1 %s.%0d seq %b settled %b idle %b obl %b quiet %b",
                     cycle, sc, host_hold, seq_own, seq_maint[sc].cmd.name(),
                     seq_maint[sc].rank, slot_cmd[sc][1].cmd.name(), slot_cmd[sc][1].rank,
                     slot_seq[sc], settled, idle, obligation, quiet);
          end
        end
      end
      record_cycle();
      age_cycle();

      // reset in mid-program or in mid-traffic, then a cold start in the first cycle after it
      if ((reset_in_prog && !first_done && expect_q[0].size() == 4) || cycle == reset_at) begin
        reset_in_prog = 1'b0;
        reset_at      = -1;
        @(negedge clk);
        do_reset(3);
        if (seq_own !== '1 || !host_hold || clk_chg_req !== '0 || dram_reset_n_hold !== '1
            || tim_copy || status.init_done) begin
          error("outputs not at their reset values");
        end
        cycle = 0;
        num_cycles = num_cycles - 1;
        continue;
      end
      seq_maint_r = seq_maint;
      seq_own_r   = seq_own;
      seq_yield_r = seq_yield;
      @(negedge clk);
      issue = slots;
      cycle++;
    end

    // end of test
    issue = '0;
    if (seq_kind != SEQ_NONE) error("a sequence did not complete");
    if (!first_done) error("the cold start never ended");
    if (counts.exists(CMD_MRR) && !status.mrr_valid) error("mrr_valid low after MRR returns");
    if (test_name == "power" && (!counts.exists(CMD_PDE) || !counts.exists(CMD_PDX))) begin
      error("no power-down seen");
    end
    if (sr_toggle && (!counts.exists(CMD_SRE) || !counts.exists(CMD_SRX))) begin
      error("no self-refresh seen");
    end
    if (sequences_done != sequences_started) error("sequences started but not done");
    if (test_name == "stagger" && urgents < 8) error("too few staggered urgent REFs");
    if (ts_period > 0) begin
      $display("%0d timing-safe windows, %0d cadence commands, %0d window cycles in a sequence",
               ts_windows, cad_issued, ts_paused);
      if (ts_windows < 5 || cad_issued == 0 || ts_paused == 0 || srx_in_window == 0) begin
        error("too few windows, cadence commands, windows inside a sequence or SRX");
      end
      $display("%0d SRX in timing-safe mode", srx_in_window);
    end
    if (debt_permil > 0 && (debt_blocked == 0 || !counts.exists(CMD_PDE))) begin
      error("no power-down held back by debt, or no power-down at all");
    end
    if ($test$plusargs("dreset_at") && parks != 1) error("the DRAM reset never parked");
    if ($test$plusargs("dreset_at") && parked_cycles <= dreset_len) error("park too short");
    if (test_name inside {"speed", "apply"} && sequences_done < 3) error("too few sequences");
    if ((stray_pulses || pulse_all) && rejects == 0) error("no rejected command seen");
    if (urgent_permil > 0 && urgents == 0) error("no urgent REF raised");
    if (test_name == "reset_alerts" && (reset_drops == 0 || preempts == 0)) begin
      error("no Alert inside or right after a DRAM reset");
    end
    $display("%0d rejected commands, %0d urgent REFs, %0d Alerts dropped in DRAM reset", rejects,
             urgents, reset_drops);
    if (preempt_both && wait_ref_yields == 0) begin
      error("no urgent REF left when the obligations of a yield inside the quiet wait closed");
    end
    if (preempt_both && cross_ref_yields == 0) begin
      error("no yield inside the quiet wait for an urgent REF under the other subchannel's obligation");
    end
    if (preempt_test) begin
      foreach (fired[k]) if (!fired[k]) error($sformatf("pre-emption point %0d never reached", k));
      if (sequences_done < 3) error("too few sequences");
      $display("%0d obligations and %0d urgent REFs opened by the pre-emption points", preempts,
               urgents);
    end
    foreach (counts[c]) $display("  %-9s %0d", c.name(), counts[c]);
    $display("%0d cycles, %0d sequences", cycle, sequences_done);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog expired");
    $fatal(1, "watchdog expired");
  end

endmodule
