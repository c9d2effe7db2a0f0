// Unit testbench of the refresh engine against a debt and arbitration model of its own
module tb_refresh;
  import tmc_pkg::*;

  localparam int NUM_BAS = 1 << BA_W;
  localparam int MAX_ERRORS = 20;
  localparam int SLOT_ROW = 1;

  // model state
  typedef struct {
    int       debt;
    int       ck;
    bit [3:0] round;
    bit       act_block;
    bit       wake;
  } rank_model_t;

  logic                                clk;
  logic                                rst_n;
  tmc_cfg_t                            cfg;
  tmc_timing_t                         tim;
  tmc_ref_cfg_t                        ref_cfg;
  tmc_prac_cfg_t                       prac_cfg;
  logic                                temp_high;
  logic                                dram_reset;
  // the sequencer parked before a cold start, which holds the engine as a low pin does
  logic                                parked;
  logic                                hold;
  tmc_issue_t     [NUM_SLOTS-1:0]      issue;
  tmc_pwr_e       [MAX_RANKS-1:0]      pwr;
  // the power state as the sequencer decides it, which the refresh engine sees a cycle later
  tmc_pwr_e       [MAX_RANKS-1:0]      pwr_live;
  logic           [MAX_RANKS-1:0]      rank_pending;
  tmc_maint_src_t                      prac_req;
  // the slots of the previous cycle, as the PHY interface registers them for the engine
  tmc_issue_t     [NUM_SLOTS-1:0]      issue_prev;
  tmc_maint_src_t                      ref_req;
  tmc_maint_req_t                      maint;
  logic           [MAX_RANKS-1:0]      act_block;
  logic           [MAX_RANKS-1:0]      wake;
  logic           [MAX_RANKS-1:0][4:0] debt;
  logic           [MAX_RANKS-1:0]      floor;
  logic           [MAX_RANKS-1:0]      tick_near;
  logic                                refsb_fallback;

  tmc_refresh dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (cfg),
    .i_tim           (tim),
    .i_ref_cfg       (ref_cfg),
    .i_prac_cfg      (prac_cfg),
    .i_temp_high     (temp_high),
    .i_hold          (hold),
    .i_issue         (issue_prev),
    .i_pwr           (pwr),
    .i_rank_pending  (rank_pending),
    .o_ref_req       (ref_req),
    .o_act_block     (act_block),
    .o_wake          (wake),
    .o_debt          (debt),
    .o_floor         (floor),
    .o_tick_near     (tick_near),
    .o_refsb_fallback(refsb_fallback)
  );

  // maintenance arbiter of the subchannel
  tmc_maint_arb u_maint_arb (
    .i_prac_req(prac_req),
    .i_ref_req (ref_req),
    .o_maint   (maint)
  );

  // settings of the run
  string          test;
  int             cycles;
  int             seed;
  int             ranks;
  int             banks;
  int             refi;
  int             postpone;
  int             pullin;
  int             reset_at;
  int             serve_pct;
  int             max_wait;
  int             busy_max;
  int             pending_pct;
  int             cadence_pct;
  int             temp_period;
  int             act_pct;
  // DRAM resets: one every reset_period cycles, each low for 1 to reset_len cycles
  int             reset_period;
  int             reset_len;
  int             reset_left;
  int             reset_due;
  // Parks: one every park_period cycles, each starting with the pin low for up to reset_len
  // cycles (every third one without, as when software sets the bit again before the pin falls)
  // and then parked with the pin high for park_len / 2 to park_len cycles. A run with
  // park_first starts parked for that many cycles, as at bring-up.
  int             park_period;
  int             park_len;
  int             park_first;
  int             park_left;
  int             park_due;

  // model
  rank_model_t    model             [MAX_RANKS];
  tmc_maint_src_t model_ref_req;
  int             model_rr;
  int             errors;
  int             cycle;

  // environment
  int             busy              [MAX_RANKS];
  int             wait_cycles;
  tmc_maint_req_t last_maint;
  int             prac_gap;
  int             prac_hold;
  int             stream_left;
  int             stream_due;
  int             n_urgent_over_abo;
  int             pwr_hold          [MAX_RANKS];
  int             wake_wait         [MAX_RANKS];
  bit             issued_prac;

  // tallies that every test needs above zero for what it covers
  int             n_refab;
  int             n_refsb;
  int             n_rounds;
  int             n_urgent;
  int             n_opp;
  int             n_normal;
  int             n_ticks;
  int             n_prac_won;
  int             n_ref_won;
  int             n_acts_blocked;
  int             n_wake;
  int             n_sr_cycles;
  int             n_fallback;
  int             n_floor;
  int             n_limit;
  int             n_foreign;
  int             n_foreign_held;
  int             n_pre_sre;
  int             n_back_to_back;
  int             n_ts_lost;
  int             n_first_tick;
  int             max_debt_seen;
  int             min_debt_seen;
  int             n_resets;
  int             n_reset_debt;
  int             n_reset_urgent;
  int             n_reset_request;
  int             n_parks;
  int             n_long_parks;
  int             n_pinless_parks;
  int             n_park_debt;
  int             n_park_urgent;
  int             n_park_request;
  int             n_releases;

  // Another unit's REFab goes through the subchannel's gate: none while the debt is at the
  // pull-in limit, and none right after a REF that the debt does not show yet. In pre_sre
  // each such REFab, or its skip, is followed by SRE as in a speed change.
  bit             ref_driven_prev   [MAX_RANKS];
  bit             sre_pending       [MAX_RANKS];

  // closed-form cycle of the first tick after an enable or an SRX, -1 while none is due
  int             first_due         [MAX_RANKS];
  bit             tick_prev         [MAX_RANKS];
  bit             enable_prev;

  // Look-ahead for the power sequencer's PDE, which is on the slots three cycles after its
  // decision: every tick of cycle u has o_tick_near high in cycles u - 3 to u, and a raised flag
  // is followed by a tick within NEAR_SPAN cycles unless the rank stops counting. A tREFI write
  // or a reset cannot be foreseen, so the cycles around one are not judged.
  localparam int NEAR_LEAD = 3;
  localparam int NEAR_SPAN = 11;
  bit                  near_hist      [MAX_RANKS] [$];
  bit                  tick_hist      [MAX_RANKS] [$];
  bit                  count_hist     [MAX_RANKS] [$];
  bit                  excused_hist   [        $];
  int                  near_from;
  int                  n_near_checked;
  logic   [REFI_W-1:0] refi_prev;

  // CK counted per rank since refresh was enabled, for the closed-form tick count
  longint              total_ck       [MAX_RANKS];
  int                  rank_ticks     [MAX_RANKS];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // limits as the specification defines them
  function automatic int limit_hi();
    if (ref_cfg.postpone_max == 0) return 1;
    if (ref_cfg.postpone_max > 8) return 8;
    return int'(ref_cfg.postpone_max);
  endfunction

  function automatic int limit_lo();
    if (ref_cfg.pullin_max > 8) return -8;
    return -int'(ref_cfg.pullin_max);
  endfunction

  function automatic bit rank_present(int r);
    return r == 0 || cfg.two_ranks;
  endfunction

  function automatic int bas_in_round();
    return cfg.banks32 ? NUM_BAS : NUM_BAS / 2;
  endfunction

  function automatic bit refsb_fits();
    int drain;
    drain = int'(tim.t_ras) + int'(tim.t_rp);
    if (int'(tim.cwl) + 8 + int'(tim.t_wr) + int'(tim.t_rp) > drain) begin
      drain = int'(tim.cwl) + 8 + int'(tim.t_wr) + int'(tim.t_rp);
    end
    return int'(tim.t_rfcsb) + drain <= int'(tim.t_abo);
  endfunction

  // the engine sees a timing change three cycles late
  bit fits_hist[3];

  function automatic bit fallback_now();
    return ref_cfg.same_bank && prac_cfg.prac_en && !fits_hist[2];
  endfunction

  function automatic bit use_refsb();
    return ref_cfg.same_bank && !fallback_now();
  endfunction

  function automatic tmc_maint_req_t expected_maint();
    if (prac_req.req.valid && (!model_ref_req.req.valid || prac_req.pri >= model_ref_req.pri)) begin
      return prac_req.req;
    end
    return model_ref_req.req;
  endfunction

  function automatic void model_reset();
    for (int r = 0; r < MAX_RANKS; r++) begin
      model[r] = '{debt: 0, ck: 0, round: '0, act_block: 0, wake: 0};
    end
    model_ref_req = '0;
    model_rr      = 0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      total_ck[r]   = 0;
      rank_ticks[r] = 0;
      first_due[r]  = -1;
      tick_prev[r]  = 0;
    end
    // a reset clears both phases, so no closed form applies until the next enable or SRX
    enable_prev = 1;
    fits_hist   = '{0, 0, 0};
  endfunction

  // One cycle of the specification: ticks, REFs seen on the row slot, debt, then the request
  // and gates that the engine presents in the next cycle.
  function automatic void model_step();
    tmc_phy_cmd_t   row;
    tmc_maint_src_t req;
    int             best;
    int             pick;
    int             cls  [MAX_RANKS];
    bit             en;
    bit             ts;
    int             step;
    row  = issue_prev[SLOT_ROW].cmd;
    en   = ref_cfg.enable && !hold;
    ts   = prac_cfg.ts_en;
    step = temp_high ? 16 : 8;

    for (int r = 0; r < MAX_RANKS; r++) begin
      bit tick;
      bit done;
      bit here;
      bit touched;
      int next_debt;
      here    = row.valid && int'(row.rank) == r;
      touched = here && row.cmd inside {CMD_REFAB, CMD_REFSB, CMD_SRE, CMD_PDE};
      tick    = 0;
      if (!en || !rank_present(r)) begin
        model[r].ck = (r == 1) ? int'(tim.t_refi) / 2 : 0;
        total_ck[r] = model[r].ck;
      end else if (pwr[r] == PWR_SR) begin
        model[r].ck = 0;
      end else begin
        model[r].ck += step;
        total_ck[r] += step;
        if (model[r].ck >= int'(tim.t_refi)) begin
          tick = 1;
          rank_ticks[r]++;
          model[r].ck -= int'(tim.t_refi);
        end
      end
      done = 0;
      if (here && row.cmd == CMD_REFAB) done = 1;
      if (here && row.cmd == CMD_REFSB) begin
        bit full;
        model[r].round[row.ba] = 1;
        full                   = 1;
        for (int a = 0; a < bas_in_round(); a++) full &= model[r].round[a];
        if (full) begin
          done           = 1;
          model[r].round = '0;
          if (en) n_rounds++;
        end
      end
      if (!en) model[r].round = '0;
      tick_hist[r].push_back(tick);
      count_hist[r].push_back(en && rank_present(r) && pwr[r] != PWR_SR);
      if (tick && cycle >= near_from) begin
        for (int k = 0; k <= NEAR_LEAD; k++) begin
          if (!near_hist[r][cycle-k]) begin
            fail(
              $sformatf(
              "rank %0d ticks in cycle %0d with o_tick_near low in cycle %0d", r, cycle, cycle - k
              ));
          end
        end
        n_near_checked++;
      end
      if (tick) n_ticks++;
      if (tick && tick_prev[r]) n_back_to_back++;
      tick_prev[r] = tick;
      if (en && !ts && rank_present(r) && done && model[r].debt + int'(tick) - 1 < limit_lo()) begin
        fail($sformatf("rank %0d: REF past the pull-in limit %0d", r, limit_lo()));
      end

      // The first tick after an enable comes ceil((tREFI - phase) / 8) cycles into the enabled
      // run, and the first one after an SRX ceil(tREFI / 8) cycles after it.
      if (temp_high || !en || !rank_present(
          r
        ) || (pwr[r] == PWR_SR && !(here && row.cmd == CMD_SRX))) begin
        first_due[r] = -1;
      end
      if (first_due[r] >= 0 && (tick != (cycle == first_due[r]))) begin
        fail($sformatf(
             "rank %0d: first tick %0s at cycle %0d, due at %0d",
             r,
             tick ? "early" : "missing",
             cycle,
             first_due[r]
             ));
        first_due[r] = -1;
      end else if (first_due[r] >= 0 && tick) begin
        n_first_tick++;
        first_due[r] = -1;
      end
      if (en && !enable_prev && rank_present(r) && !temp_high) begin
        int phase0;
        phase0       = (r == 1) ? int'(tim.t_refi) / 2 : 0;
        first_due[r] = cycle + (int'(tim.t_refi) - phase0 + 7) / 8 - 1;
      end
      if (here && row.cmd == CMD_SRX && en && !temp_high) begin
        first_due[r] = cycle + (int'(tim.t_refi) + 7) / 8;
      end
      if (tick && !done && model[r].debt >= limit_hi() && !ts) begin
        fail($sformatf("rank %0d: tick at the postponement limit (environment too slow)", r));
      end
      if (en && ts && rank_present(r) && tick && !done && model[r].debt >= limit_hi()) n_ts_lost++;

      // the choice for the next cycle uses the debt before this cycle's update
      cls[r] = int'(MPRI_NONE);
      if (en && !ts && rank_present(
          r
        ) && pwr[r] == PWR_AWAKE && !touched && model[r].debt > limit_lo()) begin
        if (model[r].debt >= limit_hi()) cls[r] = int'(MPRI_URGENT);
        else if (model[r].debt > 0) cls[r] = int'(MPRI_NORMAL);
        else if (!rank_pending[r]) cls[r] = int'(MPRI_OPP);
      end

      next_debt = model[r].debt + int'(tick) - int'(done);
      if (next_debt > limit_hi()) next_debt = limit_hi();
      if (next_debt < limit_lo()) next_debt = limit_lo();
      if (!en || !rank_present(r)) next_debt = 0;
      model[r].debt      = next_debt;
      model[r].act_block = en && !ts && next_debt >= limit_hi();
      model[r].wake      = en && !ts && rank_present(r) && pwr[r] == PWR_PD && next_debt > 0;
    end

    best = int'(MPRI_NONE);
    pick = model_rr;
    for (int k = 0; k < MAX_RANKS; k++) begin
      int r;
      r = (model_rr + k) % MAX_RANKS;
      if (cls[r] > best) begin
        best = cls[r];
        pick = r;
      end
    end
    req = '0;
    if (best != int'(MPRI_NONE)) begin
      req.pri           = tmc_mpri_e'(best);
      req.req.valid     = 1;
      req.req.rank      = RANK_W'(pick);
      req.req.drain     = 1;
      req.req.block_act = best == int'(MPRI_URGENT);
      if (use_refsb() && best != int'(MPRI_URGENT)) begin
        req.req.cmd = CMD_REFSB;
        for (int a = NUM_BAS - 1; a >= 0; a--) begin
          if (!model[pick].round[a]) req.req.ba = BA_W'(a);
        end
      end else begin
        req.req.cmd = CMD_REFAB;
      end
    end
    model_ref_req = req;
    if (row.valid && row.cmd inside {CMD_REFAB, CMD_REFSB})
      model_rr = (int'(row.rank) + 1) % MAX_RANKS;
    enable_prev = en;
  endfunction

  bit hold_prev;

  // outputs against the model, each cycle
  task automatic check_outputs();
    tmc_maint_req_t exp;
    exp = expected_maint();
    for (int r = 0; r < MAX_RANKS; r++) near_hist[r].push_back(tick_near[r]);
    // From the cycle after the first held one, the subchannel's ranks have no debt, no request
    // and no gate, whatever the model says.
    if (hold_prev) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (debt[r] != '0 || act_block[r] || wake[r]) begin
          fail($sformatf(
               "rank %0d keeps debt %0d, ACT block %0b or wake %0b in a hold",
               r,
               $signed(
                 debt[r]
               ),
               act_block[r],
               wake[r]
               ));
        end
      end
      if (maint.valid && !(prac_req.req.valid && maint == prac_req.req)) begin
        fail($sformatf("refresh request %p in a hold", maint));
      end
    end
    if (maint !== exp) begin
      fail($sformatf("o_maint %p, expected %p", maint, exp));
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      if ($signed(debt[r]) != model[r].debt) begin
        fail($sformatf("rank %0d debt %0d, expected %0d", r, $signed(debt[r]), model[r].debt));
      end
      if (floor[r] !== (ref_cfg.enable && model[r].debt <= limit_lo())) begin
        fail($sformatf(
             "rank %0d floor %0b with debt %0d and pull-in limit %0d",
             r,
             floor[r],
             model[r].debt,
             limit_lo()
             ));
      end
      if (act_block[r] !== model[r].act_block) begin
        fail($sformatf("rank %0d act_block %0b, expected %0b", r, act_block[r], model[r].act_block
             ));
      end
      if (wake[r] !== model[r].wake) begin
        fail($sformatf("rank %0d wake %0b, expected %0b", r, wake[r], model[r].wake));
      end
      if (model[r].debt > max_debt_seen) max_debt_seen = model[r].debt;
      if (model[r].debt < min_debt_seen) min_debt_seen = model[r].debt;
      if (ref_cfg.enable && rank_present(r) && model[r].debt == limit_hi()) n_limit++;
      if (ref_cfg.enable && rank_present(r) && limit_lo() < 0 && model[r].debt == limit_lo())
        n_floor++;
      if (pwr[r] == PWR_SR) n_sr_cycles++;
    end
    if (refsb_fallback !== fallback_now()) begin
      fail($sformatf("refsb_fallback %0b, expected %0b", refsb_fallback, fallback_now()));
    end
    if (refsb_fallback) n_fallback++;
    if (maint.valid && maint.cmd inside {CMD_REFAB, CMD_REFSB} && pwr[maint.rank] != PWR_AWAKE &&
        !prac_cfg.ts_en) begin
      fail($sformatf(
           "REF requested for rank %0d in power state %s", maint.rank, pwr[maint.rank].name()));
    end
  endtask

  // the PRAC request stream: RFMab of the three PRAC classes, and cadence REFab in
  // timing-safe mode, with bounded bursts of Alert obligations
  task automatic drive_prac();
    // Back-to-back Alerts: every obligation is due for a few cycles, then the rest of its
    // sequence is presented below urgent refresh, and the next Alert follows at once.
    if (test == "abo_stream") begin
      int r;
      issued_prac = 0;
      if (stream_left == 0) begin
        stream_left = urand(100, 1500);
        stream_due  = urand(2, 12);
      end
      stream_left--;
      if (stream_due > 0) stream_due--;
      r        = urand(0, ranks - 1);
      prac_req = '0;
      if (pwr_live[r] != PWR_AWAKE) return;
      prac_req.req.valid = 1;
      prac_req.req.cmd   = CMD_RFMAB;
      prac_req.req.rank  = RANK_W'(r);
      prac_req.req.drain = 1;
      prac_req.pri       = stream_due > 0 ? MPRI_ABO : MPRI_CADENCE;
      if (maint.valid && maint.cmd == CMD_REFAB && maint.block_act) n_urgent_over_abo++;
      return;
    end
    if (issued_prac) begin
      prac_req    = '0;
      issued_prac = 0;
      prac_gap    = urand(1, 6);
      return;
    end
    if (prac_req.req.valid) begin
      if (prac_hold > 0) prac_hold--;
      else if (chance(20)) prac_req = '0;
      return;
    end
    if (prac_gap > 0) begin
      prac_gap--;
      return;
    end
    if (test inside {"arb_order", "arb_tie", "random"}) begin
      if (chance(30)) begin
        int r;
        r = urand(0, ranks - 1);
        if (pwr_live[r] != PWR_AWAKE) return;
        prac_req.req.valid = 1;
        prac_req.req.cmd   = CMD_RFMAB;
        prac_req.req.rank  = RANK_W'(r);
        prac_req.req.drain = 1;
        case (urand(
          0, 2
        ))
          0: prac_req.pri = MPRI_ABO;
          1: prac_req.pri = MPRI_CADENCE;
          default: prac_req.pri = MPRI_RAA;
        endcase
        // any class at all, to meet the refresh request on its own class
        if (test == "arb_tie") prac_req.pri = tmc_mpri_e'(urand(1, 6));
        prac_hold = urand(0, 8);
      end
    end else if (test == "ts_mode") begin
      if (chance(cadence_pct)) begin
        int r;
        r = urand(0, ranks - 1);
        if (pwr_live[r] != PWR_AWAKE) return;
        prac_req.req.valid = 1;
        prac_req.req.cmd   = chance(50) ? CMD_REFAB : CMD_RFMAB;
        prac_req.req.rank  = RANK_W'(r);
        prac_req.req.drain = 1;
        prac_req.pri       = MPRI_CADENCE;
        prac_hold          = 2;
      end
    end
  endtask

  // Issue stage: takes the presented request when the rank is not busy, at once for an urgent
  // REF or a PRAC request and at the test's rate otherwise, and never later than max_wait.
  // Between maintenance commands it places ACTs that obey the gates.
  task automatic drive_issue();
    tmc_phy_cmd_t cmd;
    bit           take;
    cmd  = '0;
    take = 0;
    // The sequencer owns the slots around a DRAM reset and while parked, so nothing issues.
    if (hold) begin
      issue = '0;
      for (int r = 0; r < MAX_RANKS; r++) ref_driven_prev[r] = 0;
      last_maint  = maint;
      wait_cycles = 0;
      return;
    end
    if (maint.valid && maint == last_maint) wait_cycles++;
    else wait_cycles = 0;
    last_maint = maint;

    // As tRFC and the issue stage's grant hold do, no REF follows a REF to its rank in the
    // next cycle, before the debt shows the first one.
    if (maint.valid && busy[maint.rank] == 0 && pwr_live[maint.rank] == PWR_AWAKE &&
        !(maint.cmd inside {CMD_REFAB, CMD_REFSB} && ref_driven_prev[maint.rank])) begin
      if (maint == prac_req.req && prac_req.req.valid) take = chance(60) || wait_cycles >= max_wait;
      else if (maint.block_act) take = chance(70) || wait_cycles >= max_wait;
      else take = chance(serve_pct) || (wait_cycles >= max_wait && serve_pct > 0);
    end
    if (take) begin
      cmd.valid = 1;
      cmd.cmd   = maint.cmd;
      cmd.rank  = maint.rank;
      cmd.ba    = maint.cmd == CMD_REFSB ? maint.ba : '0;
      cmd.phase = PHASE_W'(urand(0, 7));
      if (maint == prac_req.req && prac_req.req.valid) begin
        issued_prac = 1;
        n_prac_won++;
      end else begin
        n_ref_won++;
        if (maint.block_act) n_urgent++;
      end
      busy[maint.rank] = maint.cmd == CMD_REFSB ? urand(1, busy_max / 4 + 1) : urand(1, busy_max);
      wait_cycles      = 0;
    end else if ((test == "foreign" && chance(
        3
      )) || (test == "pre_sre" && urand(
        0, 399
      ) == 0)) begin
      int r;
      r = urand(0, ranks - 1);
      if (pwr_live[r] == PWR_AWAKE && busy[r] == 0 && !ref_driven_prev[r] && !sre_pending[r]) begin
        if (ref_cfg.enable && $signed(debt[r]) <= limit_lo()) begin
          n_foreign_held++;
        end else begin
          cmd.valid = 1;
          cmd.cmd   = CMD_REFAB;
          cmd.rank  = RANK_W'(r);
          busy[r]   = urand(1, busy_max);
          n_foreign++;
        end
        if (test == "pre_sre") begin
          sre_pending[r] = 1;
          n_pre_sre++;
        end
      end
    end else if (chance(act_pct)) begin
      int r;
      r = urand(0, ranks - 1);
      if (act_block[r] || (maint.valid && maint.rank == RANK_W'(r) && (maint.drain || maint.block_act)))
      begin
        n_acts_blocked++;
      end else if (pwr_live[r] == PWR_AWAKE && busy[r] == 0) begin
        cmd.valid = 1;
        cmd.cmd   = CMD_ACT;
        cmd.rank  = RANK_W'(r);
        cmd.bg    = BG_W'(urand(0, 7));
        cmd.ba    = BA_W'(urand(0, bas_in_round() - 1));
      end
    end
    issue               = '0;
    issue[SLOT_ROW].cmd = cmd;
    for (int r = 0; r < MAX_RANKS; r++) begin
      ref_driven_prev[r] = cmd.valid && cmd.cmd inside {CMD_REFAB, CMD_REFSB} && int'(cmd.rank) == r;
    end
    if (cmd.valid && cmd.cmd == CMD_REFAB) n_refab++;
    if (cmd.valid && cmd.cmd == CMD_REFSB) n_refsb++;
    if (maint.valid && !maint.block_act && maint.cmd inside {CMD_REFAB, CMD_REFSB} &&
        !(maint == prac_req.req && prac_req.req.valid)) begin
      if (model_ref_req.pri == MPRI_OPP) n_opp++;
      if (model_ref_req.pri == MPRI_NORMAL) n_normal++;
    end
  endtask

  // power-down and self-refresh, with their entry and exit commands on the row slot when the
  // issue stage left it free; a rank asking to wake leaves power-down within a few cycles
  task automatic drive_power(output tmc_pwr_e next[MAX_RANKS]);
    for (int r = 0; r < MAX_RANKS; r++) next[r] = pwr_live[r];
    if (!(test inside {"sleep", "random", "pre_sre"}) || hold) return;
    for (int r = 0; r < ranks; r++) begin
      if (pwr_hold[r] > 0) pwr_hold[r]--;
      if (wake[r]) wake_wait[r]++;
      else wake_wait[r] = 0;
      if (wake[r]) n_wake++;
    end
    if (issue[SLOT_ROW].cmd.valid) return;
    for (int r = 0; r < ranks; r++) begin
      tmc_cmd_e c;
      c = CMD_NOP;
      if (test == "pre_sre") begin
        if (pwr_live[r] == PWR_AWAKE && sre_pending[r]) begin
          c              = CMD_SRE;
          sre_pending[r] = 0;
        end else if (pwr_live[r] == PWR_SR && pwr_hold[r] == 0 && chance(3)) begin
          c = CMD_SRX;
        end
      end else if (pwr_live[r] == PWR_AWAKE && pwr_hold[r] == 0 && busy[r] == 0 && chance(4)) begin
        c = chance(50) ? CMD_SRE : CMD_PDE;
      end else if (pwr_live[r] == PWR_PD && (wake_wait[r] > urand(
          0, 6
        ) || (pwr_hold[r] == 0 && chance(
          3
        )))) begin
        c = CMD_PDX;
      end else if (pwr_live[r] == PWR_SR && pwr_hold[r] == 0 && chance(3)) begin
        c = CMD_SRX;
      end
      if (c != CMD_NOP) begin
        issue[SLOT_ROW].cmd.valid = 1;
        issue[SLOT_ROW].cmd.cmd   = c;
        issue[SLOT_ROW].cmd.rank  = RANK_W'(r);
        next[r]                   = c == CMD_SRE ? PWR_SR : c == CMD_PDE ? PWR_PD : PWR_AWAKE;
        pwr_hold[r]               = urand(5, 80);
        break;
      end
    end
  endtask

  function automatic void set_timing(bit fit);
    tim         = '0;
    tim.t_refi  = REFI_W'(refi);
    tim.t_ras   = 61;
    tim.t_rp    = 137;
    tim.cwl     = 60;
    tim.t_wr    = 114;
    tim.t_rfcsb = 494;
    // 813 CK of tRFCsb and drain; a window of 900 fits it and 684 does not
    tim.t_abo   = fit ? 900 : 684;
    if (fit && chance(50)) begin
      // the read drain decides this time
      tim.t_ras = 400;
      tim.t_abo = 1031;
    end
  endfunction

  initial begin
    tmc_pwr_e next_pwr[MAX_RANKS];
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ranks=%d", ranks)) ranks = 2;
    if (!$value$plusargs("banks=%d", banks)) banks = 32;
    if (!$value$plusargs("refi=%d", refi)) refi = 1024;
    if (!$value$plusargs("postpone=%d", postpone)) postpone = 4;
    if (!$value$plusargs("pullin=%d", pullin)) pullin = 2;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("serve=%d", serve_pct)) serve_pct = 50;
    if (!$value$plusargs("max_wait=%d", max_wait)) max_wait = 6;
    if (!$value$plusargs("busy=%d", busy_max)) busy_max = 20;
    if (!$value$plusargs("pending=%d", pending_pct)) pending_pct = 50;
    if (!$value$plusargs("cadence=%d", cadence_pct)) cadence_pct = 5;
    if (!$value$plusargs("temp_period=%d", temp_period)) temp_period = 0;
    if (!$value$plusargs("act=%d", act_pct)) act_pct = 40;
    if (!$value$plusargs("reset_period=%d", reset_period)) reset_period = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 100;
    if (!$value$plusargs("park_period=%d", park_period)) park_period = 0;
    if (!$value$plusargs("park_len=%d", park_len)) park_len = 1000;
    if (!$value$plusargs("park_first=%d", park_first)) park_first = 0;
    void'($urandom(seed));

    cfg           = '0;
    cfg.two_ranks = ranks == 2;
    cfg.banks32   = banks == 32;
    set_timing(test != "prac_fallback");
    ref_cfg = '0;
    ref_cfg.enable = 1;
    ref_cfg.same_bank = test inside {"refsb_rounds", "prac_fallback"} ||
                        (test == "random" && chance(50)) || $test$plusargs("same_bank");
    ref_cfg.postpone_max = 4'(postpone);
    ref_cfg.pullin_max = 4'(pullin);
    prac_cfg = '0;
    prac_cfg.prac_en = test == "prac_fallback";
    prac_cfg.ts_en = test == "ts_mode";
    temp_high = 0;
    issue = '0;
    issue_prev = '0;
    pwr = {MAX_RANKS{PWR_AWAKE}};
    pwr_live = {MAX_RANKS{PWR_AWAKE}};
    rank_pending = '0;
    prac_req = '0;
    last_maint = '0;
    issued_prac = 0;
    prac_gap = 0;
    prac_hold = 0;
    wait_cycles = 0;
    for (int r = 0; r < MAX_RANKS; r++) begin
      busy[r]            = 0;
      ref_driven_prev[r] = 0;
      sre_pending[r]     = 0;
      pwr_hold[r]        = 20;
      wake_wait[r]       = 0;
    end
    max_debt_seen = 0;
    min_debt_seen = 0;
    errors        = 0;
    dram_reset    = 0;
    parked        = 0;
    hold          = 0;
    hold_prev     = 0;
    reset_left    = 0;
    reset_due     = -1;
    park_left     = 0;
    park_due      = -1;

    rst_n         = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    model_reset();
    refi_prev      = tim.t_refi;
    near_from      = NEAR_LEAD + 2;
    n_near_checked = 0;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // settings that change during the run
      if (temp_period > 0) temp_high = (cycle / temp_period) % 2 == 1;
      if (test == "prac_fallback" && cycle % 3000 == 2999) begin
        set_timing(!refsb_fits());
        prac_cfg.prac_en = chance(80);
      end
      if (test == "random" && cycle % 4000 == 3999) begin
        ref_cfg.same_bank = chance(50);
      end
      // tREFI of a shadow apply, at times a third of the old one so that the kept phase gives
      // ticks in consecutive cycles
      if (test == "refi_change" && cycle % 1500 == 1499) begin
        tim.t_refi = REFI_W'(chance(40) ? refi / 3 : urand(refi / 2, refi + refi / 2));
      end
      if (test == "enable" && cycle % 2000 == 1999) ref_cfg.enable = 0;
      if (test == "enable" && cycle % 2000 == 1999 - urand(0, 400) && !ref_cfg.enable) begin
        ref_cfg.enable = 1;
      end
      // A park starts at the debt and request it meets, and the issue stage then alternates
      // between serving nothing and serving every REF, as in dram_reset below.
      parked = 0;
      if (park_period > 0 && park_left == 0 && cycle % park_period == park_period - 1) begin
        park_due = cycle;
      end
      if (park_due >= 0 && (cycle - park_due > 400 ||
                            (serve_pct == 0 ? act_block != '0 : maint.valid))) begin
        park_due   = -1;
        reset_left = n_parks % 3 == 1 ? 0 : urand(1, reset_len);
        park_left  = reset_left + urand(park_len / 2, park_len);
        n_parks++;
        if (reset_left == 0) n_pinless_parks++;
        if (park_left - reset_left > (limit_hi() + 1) * (refi + 7) / 8) n_long_parks++;
        for (int r = 0; r < ranks; r++) begin
          if (debt[r] != '0) n_park_debt++;
          if (act_block[r]) n_park_urgent++;
        end
        if (maint.valid && maint.cmd inside {CMD_REFAB, CMD_REFSB}) n_park_request++;
        serve_pct = chance(50) ? 0 : 100;
      end
      if (park_first > 0) begin
        parked = 1;
        park_first--;
      end
      if (park_left > 0) begin
        parked = 1;
        park_left--;
      end

      // A DRAM reset starts at the debt and request it meets. In dram_reset the issue stage
      // alternates between serving nothing, so that the debt stands at the postponement limit,
      // and serving every REF, so that it stands at the pull-in limit.
      dram_reset = 0;
      if (reset_period > 0 && reset_left == 0 && cycle % reset_period == reset_period - 1) begin
        reset_due = cycle;
      end
      if (reset_due >= 0 && (test != "dram_reset" || cycle - reset_due > 400 ||
                             (serve_pct == 0 ? act_block != '0 : maint.valid))) begin
        reset_due  = -1;
        reset_left = urand(1, reset_len);
        n_resets++;
        for (int r = 0; r < ranks; r++) begin
          if (debt[r] != '0) n_reset_debt++;
          if (act_block[r]) n_reset_urgent++;
        end
        if (maint.valid && maint.cmd inside {CMD_REFAB, CMD_REFSB}) n_reset_request++;
        if (test == "dram_reset") serve_pct = chance(50) ? 0 : 100;
      end
      if (reset_left > 0) begin
        dram_reset = 1;
        reset_left--;
      end
      hold = dram_reset || parked;
      if (hold_prev && !hold) n_releases++;
      for (int r = 0; r < MAX_RANKS; r++) begin
        rank_pending[r] = chance(pending_pct);
        if (busy[r] > 0) busy[r]--;
      end
      drive_prac();
      #1;
      excused_hist.push_back(tim.t_refi != refi_prev || cycle < near_from);
      if (tim.t_refi != refi_prev) near_from = cycle + NEAR_LEAD + 2;
      refi_prev = tim.t_refi;
      check_outputs();
      issue_prev = issue;
      drive_issue();
      drive_power(next_pwr);
      #1;
      model_step();
      fits_hist[2] = fits_hist[1];
      fits_hist[1] = fits_hist[0];
      fits_hist[0] = refsb_fits();
      hold_prev    = hold;

      @(posedge clk);
      #1;
      for (int r = 0; r < MAX_RANKS; r++) begin
        pwr[r]      = pwr_live[r];
        pwr_live[r] = next_pwr[r];
      end

      if (cycle == reset_at) begin
        rst_n      = 0;
        issue      = '0;
        issue_prev = '0;
        prac_req   = '0;
        pwr        = {MAX_RANKS{PWR_AWAKE}};
        pwr_live   = {MAX_RANKS{PWR_AWAKE}};
        repeat (2) @(posedge clk);
        #1;
        rst_n = 1;
        model_reset();
        for (int r = 0; r < MAX_RANKS; r++) begin
          busy[r]            = 0;
          ref_driven_prev[r] = 0;
          sre_pending[r]     = 0;
        end
        last_maint  = '0;
        wait_cycles = 0;
        issued_prac = 0;
        hold_prev   = 0;
        near_from   = cycle + 1 + NEAR_LEAD + 2;
      end
      @(negedge clk);
    end

    $display("refab %0d refsb %0d rounds %0d ticks %0d urgent %0d normal %0d opp %0d", n_refab,
             n_refsb, n_rounds, n_ticks, n_urgent, n_normal, n_opp);
    $display(
      "prac won %0d ref won %0d acts held %0d wake %0d sr cycles %0d fallback %0d foreign %0d",
      n_prac_won, n_ref_won, n_acts_blocked, n_wake, n_sr_cycles, n_fallback, n_foreign);
    $display("debt range seen [%0d, %0d], cycles at limit %0d at floor %0d", min_debt_seen,
             max_debt_seen, n_limit, n_floor);
    $display("foreign held %0d pre-SRE %0d first ticks %0d back-to-back ticks %0d", n_foreign_held,
             n_pre_sre, n_first_tick, n_back_to_back);
    $display("ticks lost at the limit in timing-safe mode %0d", n_ts_lost);
    $display("ticks checked against the look-ahead %0d", n_near_checked);
    $display("DRAM resets %0d, met with debt %0d, urgent %0d, a REF request %0d", n_resets,
             n_reset_debt, n_reset_urgent, n_reset_request);
    $display(
      "parks %0d, long %0d, without the pin %0d, met with debt %0d, urgent %0d, a REF request %0d, releases %0d",
      n_parks, n_long_parks, n_pinless_parks, n_park_debt, n_park_urgent, n_park_request,
      n_releases);

    // a raised look-ahead that no tick follows
    for (int r = 0; r < ranks; r++) begin
      for (int t = 1; t + NEAR_SPAN < cycles; t++) begin
        bit explained;
        if (!near_hist[r][t]) continue;
        explained = 0;
        for (int k = t - 1; k <= t + NEAR_SPAN; k++) begin
          if (tick_hist[r][k] || !count_hist[r][k] || excused_hist[k]) explained = 1;
        end
        if (!explained) begin
          fail($sformatf(
               "rank %0d: o_tick_near high in cycle %0d with no tick up to cycle %0d",
               r,
               t,
               t + NEAR_SPAN
               ));
          break;
        end
      end
    end

    // what each test must have exercised
    if (n_ticks == 0) fail("no tREFI tick");
    if (n_near_checked == 0) fail("no tick checked against the look-ahead");
    if (n_refab + n_refsb == 0) fail("no REF issued");
    case (test)
      "postpone": begin
        if (n_urgent == 0 || n_limit == 0) fail("the postponement limit was never reached");
        if (n_acts_blocked == 0) fail("no ACT was held back by an urgent refresh");
      end
      "pullin": begin
        if (n_opp == 0 || n_floor == 0) fail("the pull-in limit was never reached");
      end
      "refsb_rounds": begin
        if (serve_pct > 0 && n_rounds == 0) fail("no complete same-bank round");
        if (serve_pct == 0 && n_urgent == 0) fail("no urgent refresh in same-bank mode");
        if (n_refab != n_urgent) fail("REFab other than an urgent one in same-bank mode");
      end
      "prac_fallback":
      if (n_fallback == 0 || n_refab == 0 || n_refsb == 0) fail("no fallback seen");
      "arb_order", "arb_tie": if (n_prac_won == 0 || n_ref_won == 0) fail("one source never won");
      "sleep": begin
        if (n_wake == 0 || n_sr_cycles == 0) fail("no wake request or no self-refresh");
        if (n_first_tick == 0) fail("no first tick after SRX checked");
      end
      "ts_mode": begin
        if (n_ref_won != 0) fail("refresh engine issued a REF in timing-safe mode");
        if ($test$plusargs("ts_lost") && n_ts_lost == 0)
          fail("no tick lost at the postponement limit");
      end
      "foreign":
      if (n_foreign == 0 || n_foreign_held == 0)
        fail("no REF from another source, or none held at the limit");
      "pre_sre": begin
        if (n_pre_sre == 0 || n_foreign == 0 || n_foreign_held == 0 || n_sr_cycles == 0) begin
          fail("no self-refresh entry with a REFab before it and one held at the pull-in limit");
        end
        if (n_first_tick == 0) fail("no first tick after SRX checked");
      end
      "refi_change": if (n_back_to_back == 0) fail("no back-to-back ticks after a tREFI change");
      "enable": if (n_first_tick < 4) fail("too few first ticks after an enable checked");
      "abo_stream":
      if (n_urgent_over_abo == 0) fail("no urgent REF presented against an Alert sequence");
      "dram_reset": begin
        if (n_resets < 4 || n_reset_urgent == 0 || n_reset_request == 0) begin
          fail("no DRAM reset met an urgent rank or a pending REF request");
        end
        if (min_debt_seen >= 0 || max_debt_seen < limit_hi()) fail("debt limits not reached");
        if (n_first_tick == 0) fail("no first tick after a DRAM reset checked");
      end
      // Every release must have shown the first tick of each rank exactly where an enable in
      // the cycle before the release puts it.
      "park": begin
        if (n_parks < 4 || n_long_parks < 2 || n_pinless_parks == 0) begin
          fail("too few parks, long parks or parks without the pin low");
        end
        if (n_park_urgent == 0 || n_park_request == 0) begin
          fail("no park met an urgent rank or a pending REF request");
        end
        if (min_debt_seen >= 0 || max_debt_seen < limit_hi()) fail("debt limits not reached");
        if (n_first_tick < ranks * n_releases) begin
          fail($sformatf("%0d first ticks checked for %0d releases", n_first_tick, n_releases));
        end
      end
      "temp", "tick_rate": begin
        if (test == "temp" && temp_period == 0) fail("temperature flag not toggled");
        // one tick per tREFI of counted CK, rank 1 half a tREFI ahead
        for (int r = 0; r < ranks; r++) begin
          if (longint'(rank_ticks[r]) != total_ck[r] / longint'(refi)) begin
            fail($sformatf(
                 "rank %0d: %0d ticks for %0d CK at tREFI %0d", r, rank_ticks[r], total_ck[r], refi
                 ));
          end
        end
      end
      default: ;
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000000;
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

endmodule
