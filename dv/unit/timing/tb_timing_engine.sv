// Random command streams against a history-based timing model, the quiet-time sequence and a
// timing set change. The engine takes the slots a cycle after they issue, as from the PHY
// interface's register, so its masks are checked against the commands up to the cycle before
// last. The issue stage's correction (tmc_sched_corr, one per bank here, and tmc_sched_soon for
// the soon bits) ANDed with them is checked against every command.
module tb_timing_engine;
  import tmc_pkg::*;
  import tmc_timing_pkg::tmc_delay_t;
  import tmc_timing_pkg::tmc_block_t;
  import tmc_timing_pkg::NUM_DELAYS;

  localparam int NUM_BGS_PER_RANK = 1 << BG_W;
  localparam int NUM_BAS = 1 << BA_W;
  localparam int BANKS_OF_RANK = NUM_BGS_PER_RANK * NUM_BAS;
  localparam int NEVER = -(1 << 30);
  localparam int SOON_CK = 23;
  localparam int MAX_ERRORS = 20;
  // the specification's controller share of the alert quiet time
  localparam int ALERT_CTRL_CK = 16;

  typedef struct {
    tmc_cmd_e cmd;
    int       rank;
    int       bg;
    int       ba;
    int       ck;
  } hist_t;

  typedef enum int {
    BANK_CLOSED,
    BANK_OPEN
  } bank_state_e;

  typedef enum int {
    RANK_ACTIVE,
    RANK_POWER_DOWN,
    RANK_SELF_REFRESH
  } rank_state_e;

  logic                                            clk;
  logic                                            rst_n;
  tmc_cfg_t                                        cfg;
  tmc_timing_t                                     tim;
  tmc_issue_t     [ NUM_SLOTS-1:0]                 issue;
  tmc_issue_t     [ NUM_SLOTS-1:0]                 issue_late;
  logic           [ MAX_RANKS-1:0][NUM_PHASES-1:0] faw_next_mask;
  logic           [ MAX_RANKS-1:0]                 faw_next_soon;
  tmc_delay_t                                      delay_next    [NUM_DELAYS];
  tmc_block_t                                      corr_block    [NUM_DELAYS];
  logic           [NUM_PHASES-1:0]                 corr_soon     [NUM_DELAYS];
  logic           [ NUM_BANKS-1:0]                 soon_act;
  logic           [ NUM_BANKS-1:0]                 soon_rd;
  logic           [ NUM_BANKS-1:0]                 soon_wr;
  logic           [ NUM_BANKS-1:0]                 soon_pre;
  tmc_phy_cmd_t   [ NUM_SLOTS-1:0]                 prev_cmd;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] corr_act;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] corr_rd;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] corr_wr;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] corr_pre;
  logic           [ MAX_RANKS-1:0][NUM_PHASES-1:0] corr_maint;
  logic           [ MAX_RANKS-1:0][NUM_PHASES-1:0] corr_mrr;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] act_mask;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] rd_mask;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] wr_mask;
  logic           [ NUM_BANKS-1:0][NUM_PHASES-1:0] pre_mask;
  tmc_rank_mask_t [ MAX_RANKS-1:0]                 rank_mask;
  logic           [ NUM_BANKS-1:0]                 act_soon;
  logic           [ NUM_BANKS-1:0]                 rd_soon;
  logic           [ NUM_BANKS-1:0]                 wr_soon;
  logic           [ NUM_BANKS-1:0]                 pre_soon;
  logic           [ MAX_RANKS-1:0]                 quiet;
  logic                                            settled;

  tmc_timing dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_cfg      (cfg),
    .i_tim      (tim),
    .i_issue        (issue_late),
    .o_act_mask     (act_mask),
    .o_rd_mask      (rd_mask),
    .o_wr_mask      (wr_mask),
    .o_pre_mask     (pre_mask),
    .o_rank_mask    (rank_mask),
    .o_faw_next_mask(faw_next_mask),
    .o_faw_next_soon(faw_next_soon),
    .o_delay_next   (delay_next),
    .o_act_soon     (act_soon),
    .o_rd_soon      (rd_soon),
    .o_wr_soon      (wr_soon),
    .o_pre_soon     (pre_soon),
    .o_quiet        (quiet),
    .o_settled      (settled)
  );

  // the issue stage's correction for every bank, from the slots of the previous cycle
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) prev_cmd[s] = issue_late[s].cmd;
  end

  tmc_sched_corr_table u_corr_table (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_delay(delay_next),
    .i_prev (prev_cmd),
    .o_block(corr_block),
    .o_soon (corr_soon)
  );

  tmc_sched_soon u_soon (
    .i_prev         (prev_cmd),
    .i_soon         (corr_soon),
    .i_faw_next_soon(faw_next_soon),
    .o_act          (soon_act),
    .o_rd           (soon_rd),
    .o_wr           (soon_wr),
    .o_pre          (soon_pre)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_corr
    logic [NUM_PHASES-1:0] maint;
    logic [NUM_PHASES-1:0] mrr;

    tmc_sched_corr u_corr (
      .i_prev    (prev_cmd),
      .i_block   (corr_block),
      .i_faw_next(faw_next_mask),
      .i_rank    (RANK_W'(b / BANKS_OF_RANK)),
      .i_bg      (BG_W'((b / NUM_BAS) % NUM_BGS_PER_RANK)),
      .i_ba      (BA_W'(b % NUM_BAS)),
      .o_act     (corr_act[b]),
      .o_rd      (corr_rd[b]),
      .o_wr      (corr_wr[b]),
      .o_pre     (corr_pre[b]),
      .o_maint   (maint),
      .o_mrr     (mrr)
    );

    if (b % BANKS_OF_RANK == 0) begin : g_rank
      assign corr_maint[b/BANKS_OF_RANK] = maint;
      assign corr_mrr[b/BANKS_OF_RANK]   = mrr;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // test knobs
  string       test_name;
  string       tim_name;
  int          num_ranks;
  int          num_banks;
  int          num_cycles;
  int          probe_pct;
  int          reset_at;
  int unsigned seed;

  // Digest of the slots driven into the engine. It is printed at the end, so that the plain and
  // the coverage build of the bench can be shown to run the same stimulus.
  int unsigned stimulus_digest = 32'h811c9dc5;

  function automatic void fold(logic [31:0] word);
    stimulus_digest = (stimulus_digest ^ word) * 32'd16777619;
  endfunction

  // model state
  hist_t       hist       [        $];
  int          last_acts  [MAX_RANKS] [$];
  int          cycle;
  logic        spill_prev;
  int          errors;
  int          checks;
  bank_state_e bank_state [NUM_BANKS];
  rank_state_e rank_state [MAX_RANKS];
  rank_state_e rank_seen  [MAX_RANKS];
  rank_state_e rank_start [MAX_RANKS];
  bit          rank_maint [MAX_RANKS];
  int          corr_checks;
  int          rank_wait  [MAX_RANKS];
  int          maint_want [MAX_RANKS];
  int          issued     [tmc_cmd_e];
  int          probes;

  // expected earliest CK per command
  int          e_idle     [NUM_BANKS];
  int          e_act      [NUM_BANKS];
  int          e_rd       [NUM_BANKS];
  int          e_wr       [NUM_BANKS];
  int          e_pre      [NUM_BANKS];
  int          e_any      [MAX_RANKS];
  int          e_mode     [MAX_RANKS];
  int          e_pden     [MAX_RANKS];
  int          e_mrr      [MAX_RANKS];
  int          e_refsbrd  [MAX_RANKS];
  int          e_faw      [MAX_RANKS];
  int          e_quiet    [MAX_RANKS];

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

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, msg);
  endfunction

  // timing sets
  task automatic set_timing(string name);
    tim = '0;
    case (name)
      // DDR5-7600 (tCK 0.263 ns), x4 32 Gb with PRAC timings
      "7600": begin
        tim.cl            = 56;
        tim.cwl           = 54;
        tim.t_rcd         = 56;
        tim.t_rp          = 137;
        tim.t_ras         = 122;
        tim.t_rc          = 198;
        tim.t_rrd_s       = 8;
        tim.t_rrd_l       = 19;
        tim.t_faw         = 32;
        tim.t_ccd_s       = 8;
        tim.t_ccd_l       = 19;
        tim.t_ccd_l_wr    = 76;
        tim.t_wtr_s       = 10;
        tim.t_wtr_l       = 38;
        tim.t_rtp         = 29;
        tim.t_wr          = 114;
        tim.t_rtrs        = 4;
        tim.t_rtw         = 4;
        tim.t_rfc         = 1559;
        tim.t_rfcsb       = 722;
        tim.t_refsbrd     = 115;
        tim.t_rfm         = 1330;
        tim.t_mrw         = 19;
        tim.t_mrd         = 53;
        tim.t_mrr         = 16;
        tim.t_xp          = 29;
        tim.t_xs          = 1597;
        tim.t_cpded       = 19;
        tim.t_refi        = 14824;
        tim.t_abo         = 684;
        tim.t_alert_quiet = 40;
        tim.t_rdpden      = 65;
        tim.t_wrpden      = 177;
      end
      // DDR5-3200 (tCK 0.625 ns), x4 32 Gb with PRAC timings
      "3200": begin
        tim.cl            = 26;
        tim.cwl           = 24;
        tim.t_rcd         = 26;
        tim.t_rp          = 58;
        tim.t_ras         = 52;
        tim.t_rc          = 84;
        tim.t_rrd_s       = 8;
        tim.t_rrd_l       = 8;
        tim.t_faw         = 32;
        tim.t_ccd_s       = 8;
        tim.t_ccd_l       = 8;
        tim.t_ccd_l_wr    = 32;
        tim.t_wtr_s       = 4;
        tim.t_wtr_l       = 16;
        tim.t_rtp         = 12;
        tim.t_wr          = 48;
        tim.t_rtrs        = 4;
        tim.t_rtw         = 4;
        tim.t_rfc         = 656;
        tim.t_rfcsb       = 304;
        tim.t_refsbrd     = 48;
        tim.t_rfm         = 560;
        tim.t_mrw         = 8;
        tim.t_mrd         = 23;
        tim.t_mrr         = 16;
        tim.t_xp          = 12;
        tim.t_xs          = 672;
        tim.t_cpded       = 8;
        tim.t_refi        = 6240;
        tim.t_abo         = 288;
        tim.t_alert_quiet = 20;
        tim.t_rdpden      = 35;
        tim.t_wrpden      = 81;
      end
      // every constraint that the issue stage corrects below 16 CK, each with its own value
      "short": begin
        tim               = '0;
        tim.cl            = 6;
        tim.cwl           = 2;
        tim.t_rcd         = 12;
        tim.t_rp          = 9;
        tim.t_ras         = 14;
        tim.t_rc          = 15;
        tim.t_rrd_s       = 5;
        tim.t_rrd_l       = 10;
        tim.t_faw         = 15;
        tim.t_ccd_s       = 8;
        tim.t_ccd_l       = 11;
        tim.t_ccd_l_wr    = 13;
        tim.t_wtr_s       = 1;
        tim.t_wtr_l       = 4;
        tim.t_rtp         = 7;
        tim.t_wr          = 3;
        tim.t_rtrs        = 3;
        tim.t_rtw         = 9;
        tim.t_rfc         = 40;
        tim.t_rfcsb       = 30;
        tim.t_refsbrd     = 10;
        tim.t_rfm         = 40;
        tim.t_mrw         = 10;
        tim.t_mrd         = 12;
        tim.t_mrr         = 9;
        tim.t_xp          = 10;
        tim.t_xs          = 40;
        tim.t_cpded       = 6;
        tim.t_refi        = 1000;
        tim.t_abo         = 100;
        tim.t_alert_quiet = 5;
        tim.t_rdpden      = 12;
        tim.t_wrpden      = 14;
      end
      // small random values reach every phase offset and a negative write-to-read gap
      default: begin
        tim.cl            = TIM_W'(8 + rnd_below(40));
        tim.cwl           = TIM_W'(rnd_below(40));
        tim.t_rcd         = TIM_W'(rnd_below(40));
        tim.t_rp          = TIM_W'(rnd_below(40));
        tim.t_ras         = TIM_W'(rnd_below(40));
        tim.t_rc          = TIM_W'(rnd_below(60));
        tim.t_rrd_s       = TIM_W'(rnd_below(12));
        tim.t_rrd_l       = TIM_W'(rnd_below(20));
        tim.t_faw         = TIM_W'(rnd_below(50));
        tim.t_ccd_s       = TIM_W'(rnd_below(12));
        tim.t_ccd_l       = TIM_W'(rnd_below(20));
        tim.t_ccd_l_wr    = TIM_W'(rnd_below(40));
        tim.t_wtr_s       = TIM_W'(rnd_below(12));
        tim.t_wtr_l       = TIM_W'(rnd_below(20));
        tim.t_rtp         = TIM_W'(rnd_below(20));
        tim.t_wr          = TIM_W'(rnd_below(40));
        tim.t_rtrs        = TIM_W'(rnd_below(8));
        tim.t_rtw         = TIM_W'(rnd_below(8));
        tim.t_rfc         = TIM_W'(rnd_below(120));
        tim.t_rfcsb       = TIM_W'(rnd_below(80));
        tim.t_refsbrd     = TIM_W'(rnd_below(30));
        tim.t_rfm         = TIM_W'(rnd_below(120));
        tim.t_mrw         = TIM_W'(rnd_below(20));
        tim.t_mrd         = TIM_W'(rnd_below(20));
        tim.t_mrr         = TIM_W'(rnd_below(20));
        tim.t_xp          = TIM_W'(rnd_below(20));
        tim.t_xs          = TIM_W'(rnd_below(120));
        tim.t_cpded       = TIM_W'(rnd_below(20));
        tim.t_refi        = 1000;
        tim.t_abo         = 100;
        tim.t_alert_quiet = TIM_W'(rnd_below(40));
        tim.t_rdpden      = TIM_W'(rnd_below(60));
        tim.t_wrpden      = TIM_W'(rnd_below(90));
      end
    endcase
  endtask

  // derived gaps, written out from the rule table
  function automatic int ck_of(logic [TIM_W-1:0] field);
    return int'(field);
  endfunction

  function automatic int write_end();
    return ck_of(tim.cwl) + 8;
  endfunction

  function automatic int ccd(logic [TIM_W-1:0] field);
    return imax(ck_of(field), 8);
  endfunction

  function automatic int rank_of(int b);
    return b / BANKS_OF_RANK;
  endfunction

  function automatic int bg_of(int b);
    return (b / NUM_BAS) % NUM_BGS_PER_RANK;
  endfunction

  function automatic int ba_of(int b);
    return b % NUM_BAS;
  endfunction

  function automatic bit bank_exists(int b);
    return rank_of(b) < num_ranks && (num_banks == 32 || ba_of(b) < 2);
  endfunction

  function automatic bit is_read_burst(tmc_cmd_e c);
    return c inside {CMD_RD, CMD_RDA, CMD_MRR};
  endfunction

  function automatic bit is_write(tmc_cmd_e c);
    return c inside {CMD_WR, CMD_WRA};
  endfunction

  // how long a command can constrain another one, used only to forget old history
  function automatic int reach(tmc_cmd_e c);
    int g;
    g = 8 + ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK;
    case (c)
      CMD_ACT, CMD_PREPB, CMD_PREAB: begin
        g = imax(g, ck_of(tim.t_rc));
        g = imax(g, ck_of(tim.t_ras));
        g = imax(g, ck_of(tim.t_rcd));
        g = imax(g, ck_of(tim.t_rp));
        g = imax(g, ck_of(tim.t_rrd_s));
        g = imax(g, ck_of(tim.t_rrd_l));
      end
      CMD_RD, CMD_RDA, CMD_MRR: begin
        g = imax(g, ck_of(tim.t_rtp) + ck_of(tim.t_rp) + ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK);
        g = imax(g, ccd(tim.t_ccd_l) + ck_of(tim.t_rtrs));
        g = imax(g, ck_of(tim.cl) + 8 + ck_of(tim.t_rtw) + ck_of(tim.t_rtrs));
        g = imax(g, ck_of(tim.t_mrr));
        g = imax(g, ck_of(tim.t_rdpden));
      end
      CMD_WR, CMD_WRA: begin
        g = imax(g, write_end() + ck_of(tim.t_wr) + ck_of(tim.t_rp) + ck_of(tim.t_alert_quiet) +
                 ALERT_CTRL_CK);
        g = imax(g, write_end() + ck_of(tim.t_wtr_l) + ck_of(tim.t_wtr_s) + ck_of(tim.t_rtrs));
        g = imax(g, ccd(tim.t_ccd_l_wr) + ck_of(tim.t_rtrs));
        g = imax(g, ck_of(tim.t_wrpden));
      end
      default: begin
        g = imax(g, ck_of(tim.t_rfc));
        g = imax(g, ck_of(tim.t_rfcsb));
        g = imax(g, ck_of(tim.t_refsbrd));
        g = imax(g, ck_of(tim.t_rfm));
        g = imax(g, ck_of(tim.t_mrd));
        g = imax(g, ck_of(tim.t_mrw));
        g = imax(g, ck_of(tim.t_xp));
        g = imax(g, ck_of(tim.t_xs));
        g = imax(g, ck_of(tim.t_cpded));
      end
    endcase
    return g + 8;
  endfunction

  // Earliest legal CK of every command from the history, one rule at a time, over the commands
  // issued before cycle `issued_before`.
  function automatic void compute_expected(int issued_before);
    for (int b = 0; b < NUM_BANKS; b++) begin
      e_idle[b] = NEVER;
      e_act[b]  = NEVER;
      e_rd[b]   = NEVER;
      e_wr[b]   = NEVER;
      e_pre[b]  = NEVER;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      e_any[r]     = NEVER;
      e_mode[r]    = NEVER;
      e_pden[r]    = NEVER;
      e_mrr[r]     = NEVER;
      e_refsbrd[r] = NEVER;
      e_faw[r]     = NEVER;
      e_quiet[r]   = NEVER;
      begin
        int acts[$];
        foreach (last_acts[r][i]) begin
          if (last_acts[r][i] < 8 * issued_before) acts.push_back(last_acts[r][i]);
        end
        if (acts.size() >= 4) e_faw[r] = acts[acts.size()-4] + ck_of(tim.t_faw);
      end
    end

    foreach (hist[i]) begin
      hist_t x;
      int    r;
      x = hist[i];
      r = x.rank;
      if (x.ck + reach(x.cmd) < 8 * cycle || x.ck >= 8 * issued_before) continue;

      // every command to the rank
      case (x.cmd)
        CMD_MRW:          e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_mrw));
        CMD_MRR:          e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_mrr));
        CMD_PDX:          e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_xp));
        CMD_SRX:          e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_xs));
        CMD_PDE, CMD_SRE: e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_cpded));
        CMD_REFAB:        e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_rfc));
        CMD_RFMAB:        e_any[r] = imax(e_any[r], x.ck + ck_of(tim.t_rfm));
        default:          ;
      endcase
      if (x.cmd inside {CMD_MRW, CMD_MPC}) e_mode[r] = imax(e_mode[r], x.ck + ck_of(tim.t_mrd));
      if (x.cmd inside {CMD_RD, CMD_RDA, CMD_MRR}) begin
        e_pden[r] = imax(e_pden[r], x.ck + ck_of(tim.t_rdpden));
      end
      if (is_write(x.cmd)) e_pden[r] = imax(e_pden[r], x.ck + ck_of(tim.t_wrpden));
      if (x.cmd == CMD_REFSB) e_refsbrd[r] = imax(e_refsbrd[r], x.ck + ck_of(tim.t_refsbrd));

      // alert quiet time
      case (x.cmd)
        CMD_ACT, CMD_PREPB, CMD_PREAB:
        e_quiet[r] = imax(e_quiet[r], x.ck + ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK);
        CMD_RDA:
        e_quiet[r] =
          imax(e_quiet[r], x.ck + ck_of(tim.t_rtp) + ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK);
        CMD_WRA:
        e_quiet[r] = imax(e_quiet[r], x.ck + write_end() + ck_of(tim.t_wr) +
                          ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK);
        default: ;
      endcase

      // MRR and the column commands of the rank share the read rules
      for (int t = 0; t < MAX_RANKS; t++) begin
        if (is_read_burst(x.cmd)) begin
          e_mrr[t] = imax(e_mrr[t], x.ck + ((t == r) ? ccd(tim.t_ccd_s) : 8 + ck_of(tim.t_rtrs)));
        end
        if (is_write(x.cmd)) begin
          e_mrr[t] = imax(
            e_mrr[t],
            x.ck + ((t == r) ? write_end() + ck_of(
              tim.t_wtr_s
            ) : write_end() + ck_of(
              tim.t_rtrs
            ) - ck_of(
              tim.cl))
          );
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        bit same_rank;
        bit same_bg;
        bit same_bank;
        same_rank = rank_of(b) == r;
        same_bg   = same_rank && bg_of(b) == x.bg;
        same_bank = same_bg && ba_of(b) == x.ba;

        // bank idle: ACT, REF and RFM wait for these
        if (same_bank) begin
          case (x.cmd)
            CMD_ACT: e_idle[b] = imax(e_idle[b], x.ck + ck_of(tim.t_rc));
            CMD_PREPB: e_idle[b] = imax(e_idle[b], x.ck + ck_of(tim.t_rp));
            CMD_RDA: e_idle[b] = imax(e_idle[b], x.ck + ck_of(tim.t_rtp) + ck_of(tim.t_rp));
            CMD_WRA:
            e_idle[b] = imax(e_idle[b], x.ck + write_end() + ck_of(tim.t_wr) + ck_of(tim.t_rp));
            default: ;
          endcase
        end
        if (same_rank && x.cmd == CMD_PREAB) e_idle[b] = imax(e_idle[b], x.ck + ck_of(tim.t_rp));
        if (same_rank && x.cmd == CMD_REFSB && ba_of(b) == x.ba) begin
          e_idle[b] = imax(e_idle[b], x.ck + ck_of(tim.t_rfcsb));
        end

        // ACT spacing
        if (same_rank && x.cmd == CMD_ACT) e_act[b] = imax(e_act[b], x.ck + ck_of(tim.t_rrd_s));
        if (same_bg && x.cmd == CMD_ACT) e_act[b] = imax(e_act[b], x.ck + ck_of(tim.t_rrd_l));
        if (same_rank && x.cmd == CMD_REFSB) begin
          e_act[b] = imax(e_act[b], x.ck + ck_of(tim.t_refsbrd));
        end

        // column commands
        if (same_bank && x.cmd == CMD_ACT) begin
          e_rd[b]  = imax(e_rd[b], x.ck + ck_of(tim.t_rcd));
          e_wr[b]  = imax(e_wr[b], x.ck + ck_of(tim.t_rcd));
          e_pre[b] = imax(e_pre[b], x.ck + ck_of(tim.t_ras));
        end
        if (is_read_burst(x.cmd)) begin
          if (same_bg && x.cmd != CMD_MRR) e_rd[b] = imax(e_rd[b], x.ck + ccd(tim.t_ccd_l));
          if (same_rank) begin
            e_rd[b] = imax(e_rd[b], x.ck + ccd(tim.t_ccd_s));
            e_wr[b] = imax(e_wr[b], x.ck + ck_of(tim.t_rtw));
          end else begin
            e_rd[b] = imax(e_rd[b], x.ck + 8 + ck_of(tim.t_rtrs));
            e_wr[b] = imax(e_wr[b], x.ck + imax(ck_of(tim.t_rtw),
                                                ck_of(tim.cl) + 8 + ck_of(tim.t_rtrs) - ck_of(tim.cwl)));
          end
          if (same_bank && x.cmd != CMD_MRR) e_pre[b] = imax(e_pre[b], x.ck + ck_of(tim.t_rtp));
        end
        if (is_write(x.cmd)) begin
          if (same_bg) begin
            e_rd[b] = imax(e_rd[b], x.ck + write_end() + ck_of(tim.t_wtr_l));
            e_wr[b] = imax(e_wr[b], x.ck + ccd(tim.t_ccd_l_wr));
          end
          if (same_rank) begin
            e_rd[b] = imax(e_rd[b], x.ck + write_end() + ck_of(tim.t_wtr_s));
            e_wr[b] = imax(e_wr[b], x.ck + ccd(tim.t_ccd_s));
          end else begin
            e_rd[b] = imax(e_rd[b], x.ck + write_end() + ck_of(tim.t_rtrs) - ck_of(tim.cl));
            e_wr[b] = imax(e_wr[b], x.ck + 8 + ck_of(tim.t_rtrs));
          end
          if (same_bank) e_pre[b] = imax(e_pre[b], x.ck + write_end() + ck_of(tim.t_wr));
        end
      end
    end
  endfunction

  // The engine leaves the CA bus to the issue stage, so only the corrected masks keep phase 0
  // clear under a two-CK command of the previous cycle.
  function automatic logic [NUM_PHASES-1:0] mask_from(int earliest, bit exists, bit ca = 1'b0);
    logic [NUM_PHASES-1:0] m;
    for (int q = 0; q < NUM_PHASES; q++) begin
      m[q] = exists && cycle != 0 && (8 * cycle + q >= earliest) && !(ca && q == 0 && spill_prev);
    end
    return m;
  endfunction

  function automatic bit soon_from(int earliest, bit exists);
    return exists && cycle != 0 && (8 * cycle + SOON_CK >= earliest);
  endfunction

  function automatic void compare_mask(string what, int index, logic [NUM_PHASES-1:0] got,
                                       logic [NUM_PHASES-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= MAX_ERRORS) begin
        $display("cycle %0d: %s[%0d] is %b, model says %b", cycle, what, index, got, want);
      end
    end
  endfunction

  function automatic void check_outputs();
    compute_expected(cycle - 1);
    check_engine();
    compute_expected(cycle);
    check_corrected();
  endfunction

  // A corrected mask must equal the model's. Where a maintenance command went to the rank in
  // the previous cycle, or any command for a maintenance mask, the correction closes the rank for
  // the cycle, and the mask must then be empty.
  function automatic void compare_corrected(string what, int index, logic [NUM_PHASES-1:0] got,
                                            logic [NUM_PHASES-1:0] want, bit closed);
    corr_checks++;
    if (closed ? (got & ~want) != '0 || got != '0 : got !== want) begin
      errors++;
      if (errors <= MAX_ERRORS) begin
        $display("cycle %0d: corrected %s[%0d] is %b, model says %b%s", cycle, what, index, got,
                 want, closed ? " (rank closed for the cycle)" : "");
      end
    end
  endfunction

  function automatic void check_corrected();
    for (int b = 0; b < NUM_BANKS; b++) begin
      int r;
      bit on;
      int act;
      r   = rank_of(b);
      on  = bank_exists(b) && rank_state[r] == RANK_ACTIVE;
      act = imax(imax(e_idle[b], e_act[b]), imax(e_any[r], e_faw[r]));
      compare_corrected("act_mask", b, act_mask[b] & corr_act[b], mask_from(act, on, 1),
                        rank_maint[r]);
      compare_corrected("rd_mask", b, rd_mask[b] & corr_rd[b],
                        mask_from(imax(e_rd[b], e_any[r]), on, 1), rank_maint[r]);
      compare_corrected("wr_mask", b, wr_mask[b] & corr_wr[b],
                        mask_from(imax(e_wr[b], e_any[r]), on, 1), rank_maint[r]);
      compare_corrected("pre_mask", b, pre_mask[b] & corr_pre[b],
                        mask_from(imax(e_pre[b], e_any[r]), on, 1), rank_maint[r]);
      compare_corrected("act_soon", b, NUM_PHASES'(act_soon[b] & soon_act[b]),
                        NUM_PHASES'(soon_from(act, on)), rank_maint[r]);
      compare_corrected("rd_soon", b, NUM_PHASES'(rd_soon[b] & soon_rd[b]),
                        NUM_PHASES'(soon_from(imax(e_rd[b], e_any[r]), on)), rank_maint[r]);
      compare_corrected("wr_soon", b, NUM_PHASES'(wr_soon[b] & soon_wr[b]),
                        NUM_PHASES'(soon_from(imax(e_wr[b], e_any[r]), on)), rank_maint[r]);
      compare_corrected("pre_soon", b, NUM_PHASES'(pre_soon[b] & soon_pre[b]),
                        NUM_PHASES'(soon_from(imax(e_pre[b], e_any[r]), on)), rank_maint[r]);
    end
    for (int r = 0; r < num_ranks; r++) begin
      bit awake;
      bit touched;
      int all_pre;
      int all_idle;
      int sleep;
      awake   = rank_state[r] == RANK_ACTIVE;
      touched = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        touched |= issue_late[s].cmd.valid && int'(issue_late[s].cmd.rank) == r;
      end
      all_pre  = e_any[r];
      all_idle = e_any[r];
      for (int b = r * BANKS_OF_RANK; b < (r + 1) * BANKS_OF_RANK; b++) begin
        all_pre  = imax(all_pre, e_pre[b]);
        all_idle = imax(all_idle, e_idle[b]);
      end
      sleep = imax(imax(all_idle, e_quiet[r]), e_pden[r]);
      compare_corrected("prea", r, rank_mask[r].prea & corr_maint[r],
                        mask_from(all_pre, awake, 1), touched);
      compare_corrected("refab", r, rank_mask[r].refab & corr_maint[r],
                        mask_from(imax(all_idle, e_quiet[r]), awake, 1), touched);
      compare_corrected("rfm", r, rank_mask[r].rfm & corr_maint[r], mask_from(all_idle, awake, 1),
                        touched);
      compare_corrected("sre", r, rank_mask[r].sre & corr_maint[r], mask_from(sleep, awake, 1),
                        touched);
      compare_corrected("mrw", r, rank_mask[r].mrw & corr_maint[r],
                        mask_from(imax(e_mode[r], e_any[r]), awake, 1), touched);
      compare_corrected("mrr", r, rank_mask[r].mrr & corr_mrr[r],
                        mask_from(imax(imax(e_mrr[r], e_mode[r]), e_any[r]), awake, 1), touched);
      compare_corrected("pdx", r, rank_mask[r].pdx & corr_maint[r],
                        mask_from(e_any[r], rank_state[r] == RANK_POWER_DOWN, 1), touched);
    end
  endfunction

  // engine outputs, against the commands up to the cycle before last
  function automatic void check_engine();
    for (int b = 0; b < NUM_BANKS; b++) begin
      int r;
      bit on;
      int act;
      int rd;
      int wr;
      int pre;
      r   = rank_of(b);
      on  = bank_exists(b) && rank_seen[r] == RANK_ACTIVE;
      act = imax(imax(e_idle[b], e_act[b]), imax(e_any[r], e_faw[r]));
      rd  = imax(e_rd[b], e_any[r]);
      wr  = imax(e_wr[b], e_any[r]);
      pre = imax(e_pre[b], e_any[r]);
      compare_mask("act_mask", b, act_mask[b], mask_from(act, on));
      compare_mask("rd_mask", b, rd_mask[b], mask_from(rd, on));
      compare_mask("wr_mask", b, wr_mask[b], mask_from(wr, on));
      compare_mask("pre_mask", b, pre_mask[b], mask_from(pre, on));
      compare_mask("act_soon", b, NUM_PHASES'(act_soon[b]), NUM_PHASES'(soon_from(act, on)));
      compare_mask("rd_soon", b, NUM_PHASES'(rd_soon[b]), NUM_PHASES'(soon_from(rd, on)));
      compare_mask("wr_soon", b, NUM_PHASES'(wr_soon[b]), NUM_PHASES'(soon_from(wr, on)));
      compare_mask("pre_soon", b, NUM_PHASES'(pre_soon[b]), NUM_PHASES'(soon_from(pre, on)));
    end

    for (int r = 0; r < MAX_RANKS; r++) begin
      bit on;
      bit awake;
      int all_pre;
      int all_idle;
      int sleep;
      on       = r < num_ranks;
      awake    = on && rank_seen[r] == RANK_ACTIVE;
      all_pre  = e_any[r];
      all_idle = e_any[r];
      for (int b = r * BANKS_OF_RANK; b < (r + 1) * BANKS_OF_RANK; b++) begin
        all_pre  = imax(all_pre, e_pre[b]);
        all_idle = imax(all_idle, e_idle[b]);
      end
      sleep = imax(imax(all_idle, e_quiet[r]), e_pden[r]);
      compare_mask("prea", r, rank_mask[r].prea, mask_from(all_pre, awake));
      compare_mask("refab", r, rank_mask[r].refab, mask_from(imax(all_idle, e_quiet[r]), awake));
      compare_mask("rfm", r, rank_mask[r].rfm, mask_from(all_idle, awake));
      compare_mask("pde", r, rank_mask[r].pde, mask_from(sleep, awake));
      compare_mask("sre", r, rank_mask[r].sre, mask_from(sleep, awake));
      compare_mask("mrw", r, rank_mask[r].mrw, mask_from(imax(e_mode[r], e_any[r]), awake));
      compare_mask("mrr", r, rank_mask[r].mrr,
                   mask_from(imax(imax(e_mrr[r], e_mode[r]), e_any[r]), awake));
      compare_mask("mpc", r, rank_mask[r].mpc, mask_from(imax(e_mode[r], e_any[r]), awake));
      compare_mask("pdx", r, rank_mask[r].pdx,
                   mask_from(e_any[r], on && rank_seen[r] == RANK_POWER_DOWN));
      compare_mask("srx", r, rank_mask[r].srx,
                   mask_from(e_any[r], on && rank_seen[r] == RANK_SELF_REFRESH));
      for (int a = 0; a < NUM_BAS; a++) begin
        int set_idle;
        set_idle = imax(imax(e_any[r], e_refsbrd[r]), e_quiet[r]);
        for (int g = 0; g < NUM_BGS_PER_RANK; g++) begin
          set_idle = imax(set_idle, e_idle[r*BANKS_OF_RANK+g*NUM_BAS+a]);
        end
        compare_mask("refsb", r * NUM_BAS + a, rank_mask[r].refsb[a], mask_from(set_idle, awake));
      end
      compare_mask("quiet", r, NUM_PHASES'(quiet[r]),
                   NUM_PHASES'(cycle != 0 && 8 * cycle >= e_quiet[r]));
    end
    compare_mask("settled", 0, NUM_PHASES'(settled),
                 NUM_PHASES'(cycle != 0 && 8 * cycle >= latest_constraint()));
  endfunction

  // the end of the longest constraint still running, over every timer of the engine
  function automatic int latest_constraint();
    int latest;
    latest = NEVER;
    for (int b = 0; b < NUM_BANKS; b++) begin
      latest = imax(latest, imax(imax(e_idle[b], e_act[b]), imax(e_rd[b], e_wr[b])));
      latest = imax(latest, e_pre[b]);
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      latest = imax(latest, imax(imax(e_any[r], e_mode[r]), imax(e_mrr[r], e_refsbrd[r])));
      latest = imax(latest, imax(e_quiet[r], e_pden[r]));
      foreach (last_acts[r][i]) begin
        if (last_acts[r][i] < 8 * (cycle - 1)) begin
          latest = imax(latest, last_acts[r][i] + ck_of(tim.t_faw));
        end
      end
    end
    return latest;
  endfunction

  // record the commands of this cycle and age the history
  function automatic void record(tmc_issue_t [NUM_SLOTS-1:0] slots);
    spill_prev = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      hist_t x;
      if (!slots[s].cmd.valid) continue;
      x.cmd  = slots[s].cmd.cmd;
      x.rank = int'(slots[s].cmd.rank);
      x.bg   = int'(slots[s].cmd.bg);
      x.ba   = int'(slots[s].cmd.ba);
      x.ck   = 8 * cycle + int'(slots[s].cmd.phase);
      if ($test$plusargs("trace")) begin
        $display("cycle %0d: %s rank %0d bg %0d ba %0d at CK %0d", cycle, x.cmd.name(), x.rank,
                 x.bg, x.ba, x.ck);
      end
      hist.push_back(x);
      if (x.cmd == CMD_ACT) begin
        last_acts[x.rank].push_back(x.ck);
        if (last_acts[x.rank].size() > 5) void'(last_acts[x.rank].pop_front());
      end
      if (is_two_ck(x.cmd) && slots[s].cmd.phase == PHASE_W'(NUM_PHASES - 1)) spill_prev = 1'b1;
      if (issued.exists(x.cmd)) issued[x.cmd]++;
      else issued[x.cmd] = 1;
    end
    if (cycle % 16 == 0) begin
      hist_t kept[$];
      foreach (hist[i]) if (hist[i].ck + reach(hist[i].cmd) >= 8 * cycle) kept.push_back(hist[i]);
      hist = kept;
    end
  endfunction

  function automatic void clear_model();
    hist.delete();
    for (int r = 0; r < MAX_RANKS; r++) begin
      last_acts[r].delete();
      rank_state[r] = RANK_ACTIVE;
      rank_seen[r]  = RANK_ACTIVE;
      rank_start[r] = RANK_ACTIVE;
      rank_maint[r] = 1'b0;
      rank_wait[r]  = 0;
      maint_want[r] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) bank_state[b] = BANK_CLOSED;
    spill_prev = 1'b0;
    issue_late = '0;
    cycle      = 0;
  endfunction

  // stimulus helpers
  function automatic tmc_issue_t make_cmd(tmc_cmd_e c, int rank, int bg, int ba, int phase);
    tmc_issue_t i;
    i           = '0;
    i.cmd.valid = 1'b1;
    i.cmd.cmd   = c;
    i.cmd.rank  = RANK_W'(rank);
    i.cmd.bg    = BG_W'(bg);
    i.cmd.ba    = BA_W'(ba);
    i.cmd.phase = PHASE_W'(phase);
    return i;
  endfunction

  // CA phases still free for a command of the given length
  function automatic logic [NUM_PHASES-1:0] ca_free(logic [NUM_PHASES-1:0] busy, bit two_ck);
    logic [NUM_PHASES-1:0] m;
    for (int q = 0; q < NUM_PHASES; q++) begin
      m[q] = !busy[q] && !(two_ck && q < NUM_PHASES - 1 && busy[q+1]) && !(q == 0 && spill_prev);
    end
    return m;
  endfunction

  function automatic logic [NUM_PHASES-1:0] occupy(tmc_issue_t i);
    logic [NUM_PHASES-1:0] m;
    m = '0;
    if (i.cmd.valid) begin
      m[i.cmd.phase] = 1'b1;
      if (is_two_ck(i.cmd.cmd) && i.cmd.phase != PHASE_W'(NUM_PHASES - 1)) begin
        m[i.cmd.phase+1] = 1'b1;
      end
    end
    return m;
  endfunction

  // a legal phase, or now and then an illegal one to probe the engine
  function automatic int pick_phase(logic [NUM_PHASES-1:0] legal, logic [NUM_PHASES-1:0] free);
    logic [NUM_PHASES-1:0] from;
    int                    choices[$];
    int                    roll;
    from = legal & free;
    roll = rnd_below(100);
    if (roll < probe_pct && (~legal & free) != '0) begin
      from = ~legal & free;
      probes++;
    end
    for (int q = 0; q < NUM_PHASES; q++) if (from[q]) choices.push_back(q);
    if (choices.size() == 0) return -1;
    return choices[rnd_below(choices.size())];
  endfunction

  function automatic bit rank_closed(int r);
    for (int b = r * BANKS_OF_RANK; b < (r + 1) * BANKS_OF_RANK; b++) begin
      if (bank_state[b] == BANK_OPEN) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit set_closed(int r, int a);
    for (int g = 0; g < NUM_BGS_PER_RANK; g++) begin
      if (bank_state[r*BANKS_OF_RANK+g*NUM_BAS+a] == BANK_OPEN) return 1'b0;
    end
    return 1'b1;
  endfunction

  // column slot: a RD, RDA, WR or WRA to an open bank
  function automatic tmc_issue_t pick_column();
    int         banks[$];
    tmc_issue_t none;
    none = '0;
    if (rnd_below(100) >= 85) return none;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_exists(
          b
        ) && bank_state[b] == BANK_OPEN && rank_state[rank_of(
          b
        )] == RANK_ACTIVE) begin
        banks.push_back(b);
      end
    end
    if (banks.size() == 0) return none;
    begin
      int       b;
      int       kind;
      int       phase;
      tmc_cmd_e c;
      b     = banks[rnd_below(banks.size())];
      kind  = rnd_below(100);
      c     = (kind < 45) ? CMD_RD : (kind < 55) ? CMD_RDA : (kind < 90) ? CMD_WR : CMD_WRA;
      phase = pick_phase(is_write(c) ? wr_mask[b] : rd_mask[b], ca_free('0, 1'b1));
      if (phase < 0) return none;
      return make_cmd(c, rank_of(b), bg_of(b), ba_of(b), phase);
    end
  endfunction

  // row slot: ACT, PRE or a maintenance command, with the rank drained first where needed
  function automatic tmc_issue_t pick_row(logic [NUM_PHASES-1:0] busy);
    tmc_issue_t none;
    int         acts       [$];
    int         pres       [$];
    int         maint_roll;
    int         act_roll;
    none = '0;

    for (int r = 0; r < num_ranks; r++) begin
      int phase;
      if (rank_state[r] != RANK_ACTIVE) begin
        if (rank_wait[r] > 0) continue;
        phase = pick_phase(
          rank_state[r] == RANK_POWER_DOWN ? rank_mask[r].pdx : rank_mask[r].srx,
          ca_free(
            busy, 1'b0)
        );
        if (phase < 0) continue;
        return make_cmd(rank_state[r] == RANK_POWER_DOWN ? CMD_PDX : CMD_SRX, r, 0, 0, phase);
      end
      maint_roll = rnd_below(1000);
      if (maint_want[r] == 0 && maint_roll < 6) maint_want[r] = 1 + rnd_below(10);
      if (maint_want[r] != 0) begin
        tmc_cmd_e                  c;
        logic     [NUM_PHASES-1:0] legal;
        int                        a;
        bit                        ready;
        a     = rnd_below(NUM_BAS);
        ready = rank_closed(r);
        case (maint_want[r])
          1: begin
            c     = CMD_REFAB;
            legal = rank_mask[r].refab;
          end
          2: begin
            c     = CMD_REFSB;
            legal = rank_mask[r].refsb[a];
            ready = set_closed(r, a);
          end
          3: begin
            c     = CMD_RFMAB;
            legal = rank_mask[r].rfm;
          end
          4: begin
            c     = CMD_MRW;
            legal = rank_mask[r].mrw;
            ready = 1'b1;
          end
          5: begin
            c     = CMD_MRR;
            legal = rank_mask[r].mrr;
            ready = 1'b1;
          end
          6: begin
            c     = CMD_MPC;
            legal = rank_mask[r].mpc;
            ready = 1'b1;
          end
          7: begin
            c     = CMD_PDE;
            legal = rank_mask[r].pde;
          end
          8: begin
            c     = CMD_SRE;
            legal = rank_mask[r].sre;
          end
          9: begin
            c     = CMD_PREAB;
            legal = rank_mask[r].prea;
            ready = 1'b1;
          end
          default: begin
            c     = CMD_REFSB;
            legal = rank_mask[r].refsb[a];
            ready = set_closed(r, a);
          end
        endcase
        if (ready) begin
          phase = pick_phase(legal, ca_free(busy, is_two_ck(c)));
          if (phase >= 0) return make_cmd(c, r, 0, a, phase);
        end
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      int r;
      r = rank_of(b);
      if (!bank_exists(b) || rank_state[r] != RANK_ACTIVE) continue;
      if (bank_state[b] == BANK_OPEN && pre_mask[b] != '0) pres.push_back(b);
      if (bank_state[b] == BANK_CLOSED && maint_want[r] == 0 && act_mask[b] != '0) begin
        acts.push_back(b);
      end
      if (bank_state[b] == BANK_OPEN && maint_want[r] != 0) pres.push_back(b);
    end
    act_roll = rnd_below(100);
    if (acts.size() > 0 && (pres.size() == 0 || act_roll < 60)) begin
      int b;
      int phase;
      b     = acts[rnd_below(acts.size())];
      phase = pick_phase(act_mask[b], ca_free(busy, 1'b1));
      if (phase >= 0) return make_cmd(CMD_ACT, rank_of(b), bg_of(b), ba_of(b), phase);
    end
    if (pres.size() > 0) begin
      int b;
      int phase;
      b     = pres[rnd_below(pres.size())];
      phase = pick_phase(pre_mask[b], ca_free(busy, 1'b0));
      if (phase >= 0) return make_cmd(CMD_PREPB, rank_of(b), bg_of(b), ba_of(b), phase);
    end
    return none;
  endfunction

  // bank and rank states after the commands of this cycle
  function automatic void apply(tmc_issue_t i);
    int r;
    int b;
    if (!i.cmd.valid) return;
    r = int'(i.cmd.rank);
    b = int'({i.cmd.rank, i.cmd.bg, i.cmd.ba});
    case (i.cmd.cmd)
      CMD_ACT:                     bank_state[b] = BANK_OPEN;
      CMD_PREPB, CMD_RDA, CMD_WRA: bank_state[b] = BANK_CLOSED;
      CMD_PREAB: begin
        for (int k = r * BANKS_OF_RANK; k < (r + 1) * BANKS_OF_RANK; k++)
        bank_state[k] = BANK_CLOSED;
        maint_want[r] = 0;
      end
      CMD_PDE: begin
        rank_state[r] = RANK_POWER_DOWN;
        rank_wait[r]  = 2 + rnd_below(20);
      end
      CMD_SRE: begin
        rank_state[r] = RANK_SELF_REFRESH;
        rank_wait[r]  = 2 + rnd_below(20);
      end
      CMD_PDX, CMD_SRX:            rank_state[r] = RANK_ACTIVE;
      default:                     ;
    endcase
    if (i.cmd.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_MRW, CMD_MRR, CMD_MPC, CMD_PDE,
                          CMD_SRE}) begin
      maint_want[r] = 0;
    end
  endfunction

  task automatic random_cycle();
    tmc_issue_t col;
    tmc_issue_t row;
    col      = pick_column();
    row      = pick_row(occupy(col));
    issue[0] = col;
    issue[1] = row;
    apply(col);
    apply(row);
    for (int r = 0; r < MAX_RANKS; r++) if (rank_wait[r] > 0) rank_wait[r]--;
  endtask

  // directed: the quiet time after RDA and WRA ends exactly at the internal precharge plus tQ
  int quiet_end;
  int quiet_end_last;
  int quiet_end_seen;
  int quiet_rank;
  int quiet_step;
  int quiet_wait;
  int quiet_seen;

  task automatic quiet_cycle();
    tmc_issue_t none;
    int         b;
    none     = '0;
    issue[0] = none;
    issue[1] = none;
    b        = quiet_rank * BANKS_OF_RANK + 5;

    // check the edge of o_quiet against the hand-computed end of the commands it has seen
    if (quiet_end_seen != NEVER) begin
      bit want;
      want = 8 * cycle >= quiet_end_seen;
      if (quiet[quiet_rank] !== want) begin
        errors++;
        $display("cycle %0d: quiet[%0d] is %b, expected %b (end CK %0d)", cycle, quiet_rank,
                 quiet[quiet_rank], want, quiet_end_seen);
      end
      if (want && quiet_end_seen == quiet_end) quiet_seen++;
    end

    case (quiet_step)
      // ACT at phase 2, then wait for it to clear
      0, 3: begin
        if (act_mask[b][2] && quiet[quiet_rank]) begin
          issue[1]   = make_cmd(CMD_ACT, quiet_rank, bg_of(b), ba_of(b), 2);
          quiet_end  = 8 * cycle + 2 + ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK;
          quiet_step = quiet_step + 1;
        end
      end
      // RDA or WRA at the first legal phase from 3 on
      1, 4: begin
        logic [NUM_PHASES-1:0] legal;
        legal = (quiet_step == 1) ? rd_mask[b] : wr_mask[b];
        for (int q = 3; q < NUM_PHASES; q++) begin
          if (legal[q] && !issue[0].cmd.valid) begin
            int t;
            t = 8 * cycle + q;
            if (quiet_step == 1) begin
              issue[0]  = make_cmd(CMD_RDA, quiet_rank, bg_of(b), ba_of(b), q);
              quiet_end = imax(quiet_end, t + ck_of(tim.t_rtp) + ck_of(tim.t_alert_quiet) +
                               ALERT_CTRL_CK);
            end else begin
              issue[0] = make_cmd(CMD_WRA, quiet_rank, bg_of(b), ba_of(b), q);
              quiet_end = imax(quiet_end, t + write_end() + ck_of(tim.t_wr) +
                               ck_of(tim.t_alert_quiet) + ALERT_CTRL_CK);
            end
            quiet_seen = 0;
            quiet_step = quiet_step + 1;
          end
        end
      end
      // let the quiet time run out and stay out
      2, 5: begin
        if (quiet_seen > 3) quiet_step = quiet_step + 1;
      end
      default: ;
    endcase
  endtask

  // Directed: one command at each phase of cycle t in a settled engine, then in cycle t+1 the
  // corrected masks of every bank and rank are checked (check_corrected), and a second command
  // goes at the first phase they allow. Banks (rank, bg, ba): 0/0/0 is the first command's,
  // 0/0/1 shares its bank group, 0/1/0 its rank and 1/0/0 is on the other rank.
  localparam int CORR_KINDS = 8;
  localparam tmc_cmd_e CORR_FIRST[CORR_KINDS] = '{
    CMD_RD, CMD_WR, CMD_RDA, CMD_WRA, CMD_ACT, CMD_PREPB, CMD_MRR, CMD_MRW
  };

  int corr_kind;
  int corr_phase;
  int corr_step;
  int corr_done;
  int corr_late;

  function automatic int first_of(logic [NUM_PHASES-1:0] m);
    for (int q = 0; q < NUM_PHASES; q++) if (m[q]) return q;
    return -1;
  endfunction

  task automatic corr_cycle();
    tmc_cmd_e first;
    int       b0;
    int       b1;
    int       b2;
    int       b3;
    issue = '0;
    first = CORR_FIRST[corr_kind];
    b0    = 0;
    b1    = 1;
    b2    = NUM_BAS;
    b3    = BANKS_OF_RANK;
    case (corr_step)
      // open the banks the commands need, then wait for every timer to run out
      0: begin
        if (settled) begin
          int want;
          want = -1;
          if (bank_state[b0] == BANK_CLOSED && first != CMD_ACT) want = b0;
          else if (bank_state[b0] == BANK_OPEN && first == CMD_ACT) begin
            issue[1] = make_cmd(CMD_PREPB, 0, 0, 0, 0);
          end else if (bank_state[b1] == BANK_CLOSED) want = b1;
          else if (bank_state[b2] == BANK_CLOSED) want = b2;
          else if (bank_state[b3] == BANK_CLOSED) want = b3;
          else corr_step = 1;
          if (want >= 0) issue[1] = make_cmd(CMD_ACT, rank_of(want), bg_of(want), ba_of(want), 0);
          apply(issue[1]);
        end
      end
      // the first command, once the banks have settled
      1: begin
        if (settled) begin
          if (is_column(first)) begin
            issue[0] = make_cmd(first, 0, 0, 0, corr_phase);
          end else begin
            issue[1] = make_cmd(first, (first == CMD_MRR) ? 1 : 0, 0, 0, corr_phase);
          end
          apply(issue[0]);
          apply(issue[1]);
          corr_step = 2;
        end
      end
      // the second command at the first corrected phase: a RD, WR or PRE to the bank group, a
      // RD to the other rank, or an ACT to the first bank
      default: begin
        logic [NUM_PHASES-1:0] m;
        tmc_issue_t            second;
        case ((corr_phase + corr_kind) % 4)
          0: begin
            m      = rd_mask[b1] & corr_rd[b1];
            second = make_cmd(CMD_RD, 0, 0, 1, 0);
          end
          1: begin
            m      = wr_mask[b2] & corr_wr[b2];
            second = make_cmd(CMD_WR, 0, 1, 0, 0);
          end
          2: begin
            m      = rd_mask[b3] & corr_rd[b3];
            second = make_cmd(CMD_RD, 1, 0, 0, 0);
          end
          default: begin
            m      = (bank_state[b0] == BANK_OPEN) ? pre_mask[b0] & corr_pre[b0] :
              act_mask[b0] & corr_act[b0];
            second = make_cmd(bank_state[b0] == BANK_OPEN ? CMD_PREPB : CMD_ACT, 0, 0, 0, 0);
          end
        endcase
        if (first_of(m) >= 0) begin
          second.cmd.phase = PHASE_W'(first_of(m));
          if (first_of(m) > 0) corr_late++;
          issue[is_column(second.cmd.cmd) ? 0 : 1] = second;
          apply(second);
        end
        corr_done++;
        corr_step = 0;
        corr_phase++;
        if (corr_phase == NUM_PHASES) begin
          corr_phase = 0;
          corr_kind++;
        end
      end
    endcase
  endtask

  // Timing set change: stop issuing, wait for o_settled, switch the set, and keep the slots empty
  // for the two cycles the reload tables need. Every old constraint has run out, so the model
  // starts again from an empty history under the new set.
  localparam int RETIME_PERIOD = 2500;

  int    retime_step;
  int    retime_hold;
  int    retime_switches;
  string retime_set;

  task automatic retime_cycle(int done_cycles);
    issue = '0;
    case (retime_step)
      0: begin
        random_cycle();
        if (done_cycles % RETIME_PERIOD == RETIME_PERIOD - 1) retime_step = 1;
      end
      1: begin
        if (settled) begin
          retime_set = (retime_set == "7600") ? "3200" : (retime_set == "3200") ? "7600" : "small";
          set_timing(retime_set);
          hist.delete();
          for (int r = 0; r < MAX_RANKS; r++) last_acts[r].delete();
          retime_switches++;
          retime_hold = 2;
          retime_step = 2;
        end
      end
      default: begin
        retime_hold--;
        if (retime_hold == 0) retime_step = 0;
      end
    endcase
  endtask

  // The previous cycle's commands move to the engine's input, as the PHY interface registers
  // them, and the model of what the engine has seen moves one cycle on.
  function automatic void advance_late();
    issue_late     = issue;
    quiet_end_seen = quiet_end_last;
    quiet_end_last = quiet_end;
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_seen[r]  = rank_start[r];
      rank_start[r] = rank_state[r];
      rank_maint[r] = issue[1].cmd.valid && int'(issue[1].cmd.rank) == r &&
        !(issue[1].cmd.cmd inside {CMD_ACT, CMD_PREPB});
    end
  endfunction

  // main loop: check in the middle of the cycle, then drive this cycle's commands
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (test_name.substr(0, 3) != "phy_") run();
  end

  task automatic run();
    int done_cycles;
    int field;
    if (!$value$plusargs("tim=%s", tim_name)) tim_name = "7600";
    if (!$value$plusargs("ranks=%d", num_ranks)) num_ranks = 2;
    if (!$value$plusargs("banks=%d", num_banks)) num_banks = 32;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 20000;
    if (!$value$plusargs("probe=%d", probe_pct)) probe_pct = 3;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;

    cfg           = '0;
    cfg.two_ranks = num_ranks == 2;
    cfg.banks32   = num_banks == 32;
    set_timing(tim_name);
    if ($value$plusargs("rtrs=%d", field)) tim.t_rtrs = TIM_W'(field);
    if ($value$plusargs("rtw=%d", field)) tim.t_rtw = TIM_W'(field);
    issue      = '0;
    rst_n      = 1'b0;
    errors     = 0;
    checks     = 0;
    corr_checks = 0;
    probes     = 0;
    quiet_end  = NEVER;
    quiet_end_last = NEVER;
    quiet_end_seen = NEVER;
    quiet_rank = num_ranks - 1;
    quiet_step = 0;
    quiet_seen = 0;
    retime_step = 0;
    retime_hold = 0;
    retime_switches = 0;
    corr_kind = 0;
    corr_phase = 0;
    corr_step = 0;
    corr_done = 0;
    corr_late = 0;
    retime_set = tim_name;
    clear_model();
    $display("test %s, timing %s, %0d rank(s), %0d banks, seed %0d", test_name, tim_name,
             num_ranks, num_banks, seed);

    repeat (4) @(negedge clk);
    done_cycles = 0;
    while (done_cycles < num_cycles) begin
      if (cycle == 0) rst_n = 1'b1;
      advance_late();
      #1;
      check_outputs();
      if (errors > MAX_ERRORS) fail($sformatf("%0d mismatches against the model", errors));
      if (cycle == 0) begin
        issue = '0;
      end else if (test_name == "quiet") begin
        quiet_cycle();
        if (quiet_step == 6) break;
      end else if (test_name == "retime") begin
        retime_cycle(done_cycles);
      end else if (test_name == "corr") begin
        corr_cycle();
        if (corr_kind == CORR_KINDS) break;
      end else begin
        random_cycle();
      end
      record(issue);
      for (int k = 0; k < $bits(issue); k += 32) fold(32'(issue >> k));
      cycle++;
      done_cycles++;

      // reset in mid-traffic: the engine forgets every command
      if (done_cycles == reset_at) begin
        @(negedge clk);
        issue = '0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        clear_model();
        continue;
      end
      @(negedge clk);
    end

    if (test_name == "quiet" && quiet_step != 6) fail("quiet sequence did not complete");
    if (test_name == "corr" && (corr_done != CORR_KINDS * NUM_PHASES || corr_late == 0)) begin
      fail($sformatf("correction sweep incomplete: %0d of %0d, %0d late", corr_done,
                     CORR_KINDS * NUM_PHASES, corr_late));
    end
    if (test_name == "retime" && retime_switches < 2) fail("fewer than two timing set changes");
    if (!(test_name inside {"quiet", "corr"}) && (issued.size() < 10 || checks == 0)) begin
      fail("too little traffic");
    end
    if (errors != 0) fail($sformatf("%0d mismatches against the model", errors));
    foreach (issued[c]) $display("  %-6s %0d", c.name(), issued[c]);
    if (test_name != "quiet" && corr_checks == 0) fail("no corrected mask was checked");
    $display("%0d cycles, %0d mask checks, %0d corrected-mask checks, %0d illegal-phase probes",
             done_cycles, checks, corr_checks, probes);
    $display("stimulus digest %08h", stimulus_digest);
    if (test_name == "corr") begin
      $display("%0d first commands, %0d second commands later than phase 0", corr_done, corr_late);
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
