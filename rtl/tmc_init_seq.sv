// Init and power sequencer, shared by both subchannels
//
// A state machine runs the software-loaded program from its cold-start or speed-change entry
// point and walks a speed-bin change, a shadow apply or a DRAM reset from the register through its
// quiesce point. Each program instruction or quiesce step becomes a set of (subchannel, rank)
// targets, and each subchannel presents one registered maintenance request for its lowest target
// until that command is seen on the slots. In normal operation the power units of the subchannels
// drive the requests instead.
module tmc_init_seq
  import tmc_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // only the rank count is used here
  input  tmc_cfg_t                                       i_cfg,
  // the sequencer reads no timing field, the timing engine applies them
  input  tmc_timing_t                                    i_tim,
  // verilator lint_on UNUSEDSIGNAL
  input  tmc_seq_cfg_t                                   i_seq_cfg,
  input  tmc_seq_instr_t  [SEQ_DEPTH-1:0]                i_prog,
  input  tmc_issue_t      [   NUM_SC-1:0][NUM_SLOTS-1:0] i_issue,
  output tmc_maint_req_t  [   NUM_SC-1:0]                o_seq_maint,
  output logic            [   NUM_SC-1:0]                o_seq_own,
  output logic            [   NUM_SC-1:0]                o_seq_yield,
  input  logic            [   NUM_SC-1:0]                i_seq_maint_ack,
  output tmc_pwr_e        [   NUM_SC-1:0][MAX_RANKS-1:0] o_pwr,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_wake,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_rank_pending,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_obligation,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_ref_urgent,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_quiet,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_ref_floor,
  input  logic            [   NUM_SC-1:0][MAX_RANKS-1:0] i_debt_due,
  input  logic            [   NUM_SC-1:0]                i_ts_window,
  input  logic            [   NUM_SC-1:0]                i_srx_allowed,
  input  logic                                           i_ts_en,
  input  logic            [   NUM_SC-1:0]                i_idle,
  input  logic            [   NUM_SC-1:0]                i_settled,
  input  logic            [   NUM_SC-1:0]                i_mrr_valid,
  input  logic            [   NUM_SC-1:0][     MR_W-1:0] i_mrr_data,
  output logic                                           o_host_hold,
  output logic                                           o_tim_copy,
  output logic            [   NUM_SC-1:0]                o_phy_clk_chg_req,
  input  logic            [   NUM_SC-1:0]                i_phy_clk_chg_ack,
  input  logic            [   NUM_SC-1:0]                i_dram_reset_n,
  output logic            [   NUM_SC-1:0]                o_dram_reset_n,
  output logic                                           o_parked,
  output tmc_seq_status_t                                o_status
);

  // cycles from raising the host hold to trusting the idle flags
  localparam int HOLD_CYCLES = 4;
  // cycles the slots stay ours before the copy, and after it until the reloads are rebuilt
  localparam int OWN_CYCLES = 2;
  localparam int COPY_CYCLES = 4;
  localparam int STEP_W = 3;
  localparam int WAIT_W = 20;

  typedef enum logic [3:0] {
    ST_UNINIT,
    ST_RUN,
    ST_HOLD,
    ST_PASS,
    ST_SETTLE,
    ST_CLOCK,
    ST_OWN,
    ST_COPY,
    ST_FETCH,
    ST_EXEC
  } state_e;

  typedef enum logic [1:0] {
    KIND_COLD,
    KIND_SPEED,
    KIND_APPLY,
    KIND_RESET
  } kind_e;

  // quiesce steps, each one command on a set of ranks
  typedef enum logic [2:0] {
    PASS_PDX,
    PASS_SRX,
    PASS_PREA,
    PASS_REF,
    PASS_SRE,
    PASS_WAKE
  } pass_e;

  typedef logic [NUM_SC-1:0][MAX_RANKS-1:0] target_t;

  state_e                                        state_r;
  state_e                                        state_nxt;
  kind_e                                         kind_r;
  kind_e                                         kind_nxt;
  pass_e                                         pass_r;
  pass_e                                         pass_nxt;
  logic           [SEQ_IDX_W-1:0]                pc_r;
  logic           [SEQ_IDX_W-1:0]                pc_nxt;
  tmc_seq_instr_t                                instr_r;
  tmc_seq_instr_t                                instr_nxt;
  logic           [   WAIT_W-1:0]                wait_r;
  logic           [   WAIT_W-1:0]                wait_nxt;
  logic           [   STEP_W-1:0]                step_r;
  logic           [   STEP_W-1:0]                step_nxt;

  // command engine
  target_t                                       todo_r;
  target_t                                       todo_nxt;
  target_t                                       issued;
  target_t                                       skipped;
  tmc_cmd_e                                      cmd_r;
  tmc_cmd_e                                      cmd_nxt;
  logic           [     MR_W-1:0]                mra_r;
  logic           [     MR_W-1:0]                mra_nxt;
  logic           [     MR_W-1:0]                mrd_r;
  logic           [     MR_W-1:0]                mrd_nxt;
  tmc_maint_req_t [   NUM_SC-1:0]                eng_req_r;
  tmc_maint_req_t [   NUM_SC-1:0]                eng_req_nxt;

  // power units
  tmc_pwr_e       [   NUM_SC-1:0][MAX_RANKS-1:0] pwr;
  tmc_maint_req_t [   NUM_SC-1:0]                auto_req;
  tmc_maint_req_t [   NUM_SC-1:0]                req;

  // handshakes and status
  logic           [   NUM_SC-1:0]                reset_hold_r;
  logic           [   NUM_SC-1:0]                reset_hold_nxt;
  logic           [   NUM_SC-1:0]                chg_req_r;
  logic           [   NUM_SC-1:0]                chg_req_nxt;
  logic           [   NUM_SC-1:0]                chg_ack_r;
  logic           [   NUM_SC-1:0]                chg_ack_nxt;
  logic                                          copy_r;
  logic                                          copy_nxt;
  logic                                          done_r;
  logic                                          init_done_r;
  logic                                          init_done_nxt;
  logic                                          parked_r;
  logic           [   NUM_SC-1:0][     MR_W-1:0] mrr_data_r;
  logic                                          mrr_valid_r;
  logic                                          mrr_clear;

  logic           [MAX_RANKS-1:0]                present;
  logic                                          all_quiet;
  logic                                          auto_busy;
  logic                                          any_obligation;
  logic           [   NUM_SC-1:0][MAX_RANKS-1:0] urgent;
  logic                                          any_urgent;
  logic           [          2:0]                pulses;
  logic           [          2:0]                pulse_taken;
  logic                                          rejected;
  logic                                          rejected_r;
  logic                                          wait_quiet;
  logic                                          wait_hit;
  logic           [   NUM_SC-1:0]                yield_r;
  logic           [   NUM_SC-1:0]                yield_nxt;
  logic           [   NUM_SC-1:0]                req_valid;
  logic           [   NUM_SC-1:0]                req_valid_d1;
  logic           [   NUM_SC-1:0]                req_valid_d2;
  logic                                          load;
  target_t                                       load_targets;

  // subchannels whose part of the current command instruction has not started, and the
  // subchannels paused for a timing-safe window until they are ready again after it
  logic           [   NUM_SC-1:0]                part_r;
  logic           [   NUM_SC-1:0]                part_nxt;
  logic           [   NUM_SC-1:0]                part_ready;
  logic           [   NUM_SC-1:0]                sc_free;
  target_t                                       part_load;
  logic                                          any_window;
  logic           [   NUM_SC-1:0]                pause_r;
  logic           [   NUM_SC-1:0]                pause_nxt;
  logic           [   NUM_SC-1:0]                pause;
  logic           [   NUM_SC-1:0]                srx_allowed_r;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      present[r] = (r == 0) || i_cfg.two_ranks;
    end
  end

  // power units of the subchannels
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_power
    tmc_init_seq_power u_power (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_two_ranks   (i_cfg.two_ranks),
      .i_enable      (state_r == ST_RUN),
      .i_drain       (state_r == ST_HOLD),
      .i_pd_en       (i_seq_cfg.pd_en),
      .i_pd_idle     (i_seq_cfg.pd_idle),
      .i_sr_req      (i_seq_cfg.sr_req),
      .i_issue       (i_issue[sc]),
      .i_wake        (i_wake[sc]),
      .i_rank_pending(i_rank_pending[sc]),
      .i_obligation  (i_obligation[sc]),
      .i_quiet       (i_quiet[sc]),
      .i_debt_due    (i_debt_due[sc]),
      .i_ts_window   (i_ts_window[sc]),
      .i_srx_allowed (i_srx_allowed[sc]),
      .o_pwr         (pwr[sc]),
      .o_req         (auto_req[sc])
    );
  end

  // An urgent REF counts only for an awake rank, because no sequence step wakes a rank for it.
  always_comb begin
    any_window     = |i_ts_window;
    auto_busy      = 1'b0;
    all_quiet      = 1'b1;
    any_obligation = |i_obligation;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        urgent[sc][r] = i_ref_urgent[sc][r] && present[r] && pwr[sc][r] == PWR_AWAKE;
      end
    end
    any_urgent = |urgent;
    // A paused subchannel resumes under the same conditions as a part starts.
    for (int sc = 0; sc < NUM_SC; sc++) begin
      sc_free[sc]    = !any_obligation && !(|urgent[sc]) && i_settled[sc];
      pause[sc]      = i_ts_window[sc] || pause_r[sc];
      pause_nxt[sc]  = i_ts_window[sc] || (pause_r[sc] && !sc_free[sc]);
      part_ready[sc] = sc_free[sc] && !pause[sc];
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      auto_busy |= auto_req[sc].valid;
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (present[r] && !i_quiet[sc][r]) begin
          all_quiet = 1'b0;
        end
      end
    end
  end

  // A WAIT with targets is a quiet wait, and a command to one of its targets restarts it
  always_comb begin
    wait_quiet = instr_r.op == SEQ_WAIT && |instr_r.sc_mask && |(instr_r.rank_mask & present);
    wait_hit   = 1'b0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_issue[sc][s].cmd.valid && instr_r.sc_mask[sc]
            && instr_r.rank_mask[i_issue[sc][s].cmd.rank]) begin
          wait_hit = wait_quiet;
        end
      end
    end
  end

  // targets of a quiesce step
  function automatic target_t pass_targets(pass_e pass);
    target_t targets;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        unique case (pass)
          PASS_PDX: targets[sc][r] = pwr[sc][r] == PWR_PD;
          PASS_SRX, PASS_WAKE: targets[sc][r] = pwr[sc][r] == PWR_SR;
          PASS_REF: targets[sc][r] = pwr[sc][r] == PWR_AWAKE && !i_ref_floor[sc][r] && !i_ts_en;
          default: targets[sc][r] = pwr[sc][r] == PWR_AWAKE;
        endcase
        targets[sc][r] = targets[sc][r] && present[r];
      end
    end
    return targets;
  endfunction

  function automatic tmc_cmd_e pass_cmd(pass_e pass);
    unique case (pass)
      PASS_PDX:            return CMD_PDX;
      PASS_SRX, PASS_WAKE: return CMD_SRX;
      PASS_PREA:           return CMD_PREAB;
      PASS_REF:            return CMD_REFAB;
      default:             return CMD_SRE;
    endcase
  endfunction

  // main state machine
  always_comb begin
    tmc_seq_instr_t                 fetched;
    logic                           has_cmd;
    logic                           advance;
    logic                           finish;
    logic                           start_pass;
    logic                           start_prog;
    logic           [SEQ_IDX_W-1:0] entry;

    state_nxt      = state_r;
    kind_nxt       = kind_r;
    pass_nxt       = pass_r;
    pc_nxt         = pc_r;
    instr_nxt      = instr_r;
    wait_nxt       = wait_r;
    step_nxt       = step_r;
    reset_hold_nxt = reset_hold_r;
    chg_req_nxt    = chg_req_r;
    chg_ack_nxt    = chg_ack_r;
    copy_nxt       = 1'b0;
    init_done_nxt  = init_done_r;
    pulse_taken    = '0;
    load           = 1'b0;
    load_targets   = '0;
    part_nxt       = part_r;
    part_load      = '0;
    cmd_nxt        = cmd_r;
    mra_nxt        = mra_r;
    mrd_nxt        = mrd_r;
    advance        = 1'b0;
    finish         = 1'b0;
    start_pass     = 1'b0;
    start_prog     = 1'b0;
    entry          = i_seq_cfg.cold_entry;
    fetched        = i_prog[pc_r];
    has_cmd        = fetched.op inside {SEQ_MRW, SEQ_MRR, SEQ_MPC};

    unique case (state_r)
      // A program would reach a DRAM that the register still holds in reset, so a cold start
      // waits for the register to release every subchannel.
      ST_UNINIT: begin
        if (i_seq_cfg.cold_start && &i_dram_reset_n) begin
          kind_nxt       = KIND_COLD;
          start_prog     = 1'b1;
          pulse_taken[0] = 1'b1;
        end
      end

      // A DRAM reset from the register quiesces as a cold restart does and then parks in
      // ST_UNINIT, where the register drives the pin.
      ST_RUN: begin
        if (i_seq_cfg.cold_start) begin
          kind_nxt       = KIND_COLD;
          state_nxt      = ST_HOLD;
          pulse_taken[0] = 1'b1;
        end else if (i_seq_cfg.speed_change) begin
          kind_nxt       = KIND_SPEED;
          state_nxt      = ST_HOLD;
          pulse_taken[1] = 1'b1;
        end else if (i_seq_cfg.shadow_apply) begin
          kind_nxt       = KIND_APPLY;
          state_nxt      = ST_HOLD;
          pulse_taken[2] = 1'b1;
        end else if (!(&i_dram_reset_n)) begin
          kind_nxt  = KIND_RESET;
          state_nxt = ST_HOLD;
        end
        step_nxt    = '0;
        chg_ack_nxt = '0;
      end

      ST_HOLD: begin
        if (step_r != STEP_W'(HOLD_CYCLES)) begin
          step_nxt = step_r + 1'b1;
        end else if (&i_idle && !auto_busy && !any_obligation && !any_window) begin
          pass_nxt   = PASS_PDX;
          start_pass = 1'b1;
        end
      end

      // The next step waits while an obligation or a timing-safe window is open, as an
      // instruction does.
      ST_PASS: begin
        if (todo_r == '0 && !any_obligation && !any_window) begin
          unique case (pass_r)
            PASS_PDX: begin
              pass_nxt   = (kind_r inside {KIND_COLD, KIND_RESET}) ? PASS_SRX : PASS_PREA;
              start_pass = 1'b1;
            end
            PASS_SRX: begin
              pass_nxt   = PASS_PREA;
              start_pass = 1'b1;
            end
            PASS_PREA: begin
              if (kind_r == KIND_SPEED) begin
                pass_nxt   = PASS_REF;
                start_pass = 1'b1;
              end else begin
                state_nxt = ST_SETTLE;
              end
            end
            PASS_REF: begin
              pass_nxt   = PASS_SRE;
              start_pass = 1'b1;
            end
            PASS_SRE: state_nxt = ST_SETTLE;
            default: begin
              entry      = i_seq_cfg.speed_entry;
              start_prog = 1'b1;
            end
          endcase
        end
      end

      // Once every rank is quiet and no obligation is open, no Alert can come from our ranks
      // until the next ACT or PRE, so we may hold the slots. A cold restart, a shadow apply and
      // a DRAM reset then wait for the timers under ownership. A speed change has every rank in
      // self-refresh already and only needs the timers settled before the clock changes.
      ST_SETTLE: begin
        step_nxt = '0;
        if (!any_obligation && !any_urgent && all_quiet && (kind_r == KIND_SPEED || !any_window))
        begin
          if (kind_r != KIND_SPEED || &chg_ack_r) begin
            state_nxt = ST_OWN;
          end else if (&i_settled) begin
            state_nxt   = ST_CLOCK;
            chg_req_nxt = '1;
          end
        end
      end

      ST_CLOCK: begin
        chg_ack_nxt = chg_ack_r | (chg_req_r & i_phy_clk_chg_ack);
        chg_req_nxt = chg_req_r & ~i_phy_clk_chg_ack;
        if (&chg_ack_r) begin
          state_nxt = ST_OWN;
        end
      end

      // The ownership takes a cycle to reach the subchannels, so settled is read from the third
      // cycle on, and nothing else issues between that read and the copy. Should an obligation
      // open meanwhile, we give the slots back for its RFMab and start over. A cold restart runs
      // its program only once a REFab that slipped in before the ownership has run out, because
      // a program command waiting out tRFC would hold the slot against a pre-emption's RFMab.
      // A DRAM reset parks here with nothing left on the slots, so its pin falls in a cycle with
      // no command, and the DRAM counts as uninitialized until the next cold start. A timing-safe
      // window also gives the slots back. It is seen TS_SEQ_AHEAD cycles before the cadence's
      // first request, which leaves room for the four owned copy cycles. In a speed change every
      // rank is in self-refresh, where the cadence has nothing to issue, so the window is no
      // reason to wait there.
      ST_OWN: begin
        if (step_r != STEP_W'(OWN_CYCLES)) begin
          step_nxt = step_r + 1'b1;
        end else if (any_obligation || any_urgent || (kind_r != KIND_SPEED && any_window)) begin
          state_nxt = ST_SETTLE;
        end else if (&i_settled && kind_r == KIND_COLD) begin
          start_prog = 1'b1;
        end else if (&i_settled && kind_r == KIND_RESET) begin
          state_nxt     = ST_UNINIT;
          init_done_nxt = 1'b0;
        end else if (&i_settled) begin
          copy_nxt  = 1'b1;
          step_nxt  = '0;
          state_nxt = ST_COPY;
        end
      end

      ST_COPY: begin
        if (step_r != STEP_W'(COPY_CYCLES - 1)) begin
          step_nxt = step_r + 1'b1;
        end else if (kind_r == KIND_SPEED) begin
          pass_nxt   = PASS_WAKE;
          start_pass = 1'b1;
        end else begin
          finish = 1'b1;
        end
      end

      // Instruction boundary. An open obligation, an urgent REF or a timing-safe window pre-empts
      // the program here, and the subchannels it is due on are yielded until it is served. A
      // command instruction starts on each subchannel separately, once no REF is urgent there
      // and its timers have run out, because a command waiting out the tRFM or tRFC of a
      // pre-emption would hold the slot against the RFMab of an Alert that comes meanwhile. With
      // staggered refresh the two subchannels may never be settled in the same cycle.
      ST_FETCH: begin
        if (!any_obligation && !any_window && (has_cmd || !any_urgent)) begin
          instr_nxt = fetched;
          state_nxt = ST_EXEC;
          wait_nxt  = fetched.wait_cycles;
          unique case (fetched.op)
            SEQ_MRW, SEQ_MRR, SEQ_MPC: begin
              load = 1'b1;
              for (int sc = 0; sc < NUM_SC; sc++) begin
                if (fetched.sc_mask[sc] && |(fetched.rank_mask & present)) begin
                  if (part_ready[sc]) begin
                    part_load[sc] = fetched.rank_mask & present;
                  end else begin
                    part_nxt[sc] = 1'b1;
                  end
                end
              end
              cmd_nxt = (fetched.op == SEQ_MRW) ? CMD_MRW : (fetched.op == SEQ_MRR) ? CMD_MRR :
                CMD_MPC;
              mra_nxt = (fetched.op == SEQ_MPC) ? '0 : fetched.mra;
              mrd_nxt = (fetched.op == SEQ_MRR) ? '0 : fetched.mrd;
            end
            SEQ_WAIT:  ;
            SEQ_RESET: reset_hold_nxt = fetched.sc_mask;
            default:   finish = 1'b1;
          endcase
        end
      end

      // A wait keeps counting while the RFMab or REF of a pre-emption go out. A quiet wait
      // starts again after every command to its targets and does not end while an obligation is
      // open, so its full time always follows the last such command.
      ST_EXEC: begin
        unique case (instr_r.op)
          SEQ_WAIT, SEQ_RESET: begin
            if (wait_hit) begin
              wait_nxt = instr_r.wait_cycles;
            end else if (wait_r != '0) begin
              wait_nxt = wait_r - 1'b1;
            end else if (!(wait_quiet && any_obligation)) begin
              reset_hold_nxt = '0;
              advance        = 1'b1;
            end
          end
          default: begin
            for (int sc = 0; sc < NUM_SC; sc++) begin
              if (part_r[sc] && part_ready[sc]) begin
                part_load[sc] = instr_r.rank_mask & present;
                part_nxt[sc]  = 1'b0;
              end
            end
            advance = todo_r == '0 && part_r == '0;
          end
        endcase
      end

      default: state_nxt = ST_UNINIT;
    endcase

    // The last table entry ends the program like an END.
    if (advance) begin
      if (pc_r == SEQ_IDX_W'(SEQ_DEPTH - 1)) begin
        finish = 1'b1;
      end else begin
        pc_nxt    = pc_r + 1'b1;
        state_nxt = ST_FETCH;
      end
    end

    if (finish) begin
      state_nxt = ST_RUN;
      if (kind_r == KIND_COLD) begin
        init_done_nxt = 1'b1;
      end
    end

    if (start_prog) begin
      pc_nxt    = entry;
      state_nxt = ST_FETCH;
    end

    if (start_pass) begin
      state_nxt    = ST_PASS;
      load         = 1'b1;
      load_targets = pass_targets(pass_nxt);
      cmd_nxt      = pass_cmd(pass_nxt);
      mra_nxt      = '0;
      mrd_nxt      = '0;
    end
  end

  // every pulse that the state machine did not take
  assign pulses   = {i_seq_cfg.shadow_apply, i_seq_cfg.speed_change, i_seq_cfg.cold_start};
  assign rejected = |(pulses & ~pulse_taken);

  // command engine: one request per subchannel, for its lowest rank still to do
  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        issued[sc][r] = eng_req_r[sc].valid && req_valid_d2[sc]
          && eng_req_r[sc].rank == RANK_W'(r)
          && i_issue[sc][NUM_SLOTS-1].cmd.valid && i_issue[sc][NUM_SLOTS-1].cmd.rank == RANK_W'(r)
          && i_issue[sc][NUM_SLOTS-1].cmd.cmd == eng_req_r[sc].cmd;
      end
    end
    mrr_clear = |issued && cmd_r == CMD_MRR;

    // A rank that reaches the pull-in limit during the refresh step is done without its REFab,
    // which would pull in past the limit. In timing-safe mode the cadence refreshes the ranks,
    // and a REFab here would still run its tRFC at the next point, so the step issues none.
    skipped   = cmd_r == CMD_REFAB ? (i_ref_floor | {NUM_SC * MAX_RANKS{i_ts_en}}) : '0;
    todo_nxt  = (load ? load_targets : todo_r & ~issued & ~skipped) | part_load;

    for (int sc = 0; sc < NUM_SC; sc++) begin
      eng_req_nxt[sc]       = '0;
      eng_req_nxt[sc].cmd   = cmd_nxt;
      eng_req_nxt[sc].mra   = mra_nxt;
      eng_req_nxt[sc].mrd   = mrd_nxt;
      eng_req_nxt[sc].drain = cmd_nxt inside {CMD_REFAB, CMD_SRE, CMD_MRW, CMD_MRR, CMD_MPC};
      for (int r = MAX_RANKS - 1; r >= 0; r--) begin
        if (todo_nxt[sc][r]) begin
          eng_req_nxt[sc].valid = 1'b1;
          eng_req_nxt[sc].rank  = RANK_W'(r);
        end
      end
    end
  end

  // An owned subchannel is yielded to the PRAC manager and the refresh engine while an
  // obligation is open or a REF is urgent on it and nothing of the current instruction or SRX
  // step is left to issue there. A RESET is never yielded, because no command may reach a rank
  // whose DRAM reset is held. An urgent REF alone does not yield a quiet wait, because it would
  // restart the wait, and the REFs of two ranks can come closer together than a tZQCAL. While an
  // obligation is open on either subchannel the RFMab restart the wait anyway, so an urgent REF
  // then yields its subchannel inside a quiet wait too, and a yield lasts until its REFs are
  // out. Alerts on one subchannel could otherwise keep a wait on both going past a tREFI with
  // the REF of the other held behind it. A subchannel paused for a timing-safe window is yielded
  // with commands left as well, and only a RESET that holds its pin keeps it.
  always_comb begin
    logic preempt_point;
    logic quiet_next;
    logic reset_next;
    logic srx_step;
    logic srx_go;
    preempt_point = state_nxt == ST_FETCH || (state_nxt == ST_EXEC && instr_nxt.op != SEQ_RESET)
      || (state_nxt == ST_PASS && pass_nxt == PASS_WAKE);
    quiet_next = state_nxt == ST_EXEC && instr_nxt.op == SEQ_WAIT && |instr_nxt.sc_mask
      && |(instr_nxt.rank_mask & present);
    reset_next = state_nxt == ST_EXEC && instr_nxt.op == SEQ_RESET;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      srx_step = state_nxt == ST_PASS && pass_nxt == PASS_WAKE && todo_nxt[sc] != '0;
      srx_go = srx_step && i_srx_allowed[sc];
      yield_nxt[sc] = !srx_go && ((preempt_point && (todo_nxt[sc] == '0 || srx_step)
        && (|i_obligation[sc] || (|urgent[sc] && (!quiet_next || any_obligation || yield_r[sc]))))
        || ((preempt_point || (reset_next && !instr_nxt.sc_mask[sc])) && pause_nxt[sc]));
    end
  end

  // Entries to sleep, refreshes and precharges step aside while an Alert obligation is open on
  // the subchannel, because our request would otherwise hold the slot that its RFMs need. A
  // PREab of the precharge step can wait out a whole tRFC behind a REFab. Wake-ups stay, since
  // the RFMab need awake ranks. Program and quiesce commands pause while a timing-safe window is
  // open and until the timers have run out after it. An SRX goes only where the cadence allows
  // it, which is inside the window, and the power units keep out of the window on their own.
  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      tmc_maint_req_t pick;
      logic           steps_aside;
      pick        = (state_r inside {ST_RUN, ST_HOLD}) ? auto_req[sc] : eng_req_r[sc];
      steps_aside = pick.cmd inside {CMD_PDE, CMD_SRE, CMD_REFAB, CMD_PREAB};
      if (steps_aside && |i_obligation[sc]) begin
        pick.valid = 1'b0;
      end
      if (pick.cmd == CMD_PDE && (i_rank_pending[sc][pick.rank] || i_wake[sc][pick.rank]
          || i_seq_cfg.sr_req[pick.rank])) begin
        pick.valid = 1'b0;
      end
      if (state_r == ST_RUN && (pick.cmd == CMD_SRE) != i_seq_cfg.sr_req[pick.rank]
          && pick.cmd inside {CMD_SRE, CMD_SRX}) begin
        pick.valid = 1'b0;
      end
      if (state_r == ST_HOLD && !(pick.cmd inside {CMD_PDX, CMD_SRX})) begin
        pick.valid = 1'b0;
      end
      if (pick.cmd == CMD_SRX ? !srx_allowed_r[sc] : !(state_r inside {ST_RUN, ST_HOLD})
          && pause[sc]) begin
        pick.valid = 1'b0;
      end
      req[sc] = pick;
    end
  end

  // A command on the slots was granted from the request we presented two cycles earlier, which
  // the subchannel registers on its way to the issue stage. That request clears its target even
  // when an obligation opening in between has withdrawn the current one.
  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      req_valid[sc] = req[sc].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_d1  <= '0;
      req_valid_d2  <= '0;
      srx_allowed_r <= '1;
    end else begin
      req_valid_d1  <= req_valid;
      req_valid_d2  <= req_valid_d1;
      srx_allowed_r <= i_srx_allowed;
    end
  end

  // registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r      <= ST_UNINIT;
      kind_r       <= KIND_COLD;
      pass_r       <= PASS_PDX;
      pc_r         <= '0;
      instr_r      <= '0;
      wait_r       <= '0;
      step_r       <= '0;
      todo_r       <= '0;
      cmd_r        <= CMD_NOP;
      mra_r        <= '0;
      mrd_r        <= '0;
      eng_req_r    <= '0;
      yield_r      <= '0;
      part_r       <= '0;
      pause_r      <= '0;
      reset_hold_r <= '0;
      chg_req_r    <= '0;
      chg_ack_r    <= '0;
      copy_r       <= 1'b0;
      done_r       <= 1'b0;
      init_done_r  <= 1'b0;
      parked_r     <= 1'b1;
      rejected_r   <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      kind_r       <= kind_nxt;
      pass_r       <= pass_nxt;
      pc_r         <= pc_nxt;
      instr_r      <= instr_nxt;
      wait_r       <= wait_nxt;
      step_r       <= step_nxt;
      todo_r       <= todo_nxt;
      cmd_r        <= cmd_nxt;
      mra_r        <= mra_nxt;
      mrd_r        <= mrd_nxt;
      eng_req_r    <= eng_req_nxt;
      yield_r      <= yield_nxt;
      part_r       <= part_nxt;
      pause_r      <= pause_nxt;
      reset_hold_r <= reset_hold_nxt;
      chg_req_r    <= chg_req_nxt;
      chg_ack_r    <= chg_ack_nxt;
      copy_r       <= copy_nxt;
      done_r       <= state_nxt == ST_RUN && state_r != ST_RUN;
      init_done_r  <= init_done_nxt;
      parked_r     <= state_nxt == ST_UNINIT;
      rejected_r   <= rejected;
    end
  end

  // MRR capture, the newest return of each subchannel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrr_data_r  <= '0;
      mrr_valid_r <= 1'b0;
    end else begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (i_mrr_valid[sc]) begin
          mrr_data_r[sc] <= i_mrr_data[sc];
        end
      end
      if (|i_mrr_valid) begin
        mrr_valid_r <= 1'b1;
      end else if (mrr_clear) begin
        mrr_valid_r <= 1'b0;
      end
    end
  end

  // outputs
  always_comb begin
    logic own;
    own = state_r inside {ST_UNINIT, ST_OWN, ST_COPY, ST_FETCH, ST_EXEC}
      || (state_r == ST_PASS && pass_r == PASS_WAKE);
    o_seq_own = {NUM_SC{own}} & ~yield_r;
    o_seq_yield = yield_r;
    o_host_hold = state_r != ST_RUN;
    o_seq_maint = req;
    o_pwr = pwr;
    o_tim_copy = copy_r;
    o_phy_clk_chg_req = chg_req_r;
    o_dram_reset_n = ~reset_hold_r & (i_dram_reset_n | {NUM_SC{state_r != ST_UNINIT}});
    o_parked = parked_r;

    o_status = '0;
    o_status.busy = !(state_r inside {ST_UNINIT, ST_RUN});
    o_status.init_done = init_done_r;
    o_status.done_event = done_r;
    o_status.cmd_rejected = rejected_r;
    o_status.mrr_data = mrr_data_r;
    o_status.mrr_valid = mrr_valid_r;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        o_status.pwr[sc][r] = pwr[sc][r];
      end
    end
  end

`ifndef SYNTHESIS
  a_copy_owned :
  assert property (@(posedge clk) disable iff (!rst_n) o_tim_copy |-> (&o_seq_own) && o_host_hold)
  else $error("timing set copy while the slots are not owned");

  a_copy_settled :
  assert property (@(posedge clk) disable iff (!rst_n) o_tim_copy |-> &i_settled)
  else $error("timing set copy while a timer still runs");

  // The acknowledge comes back through the subchannel's request and acknowledge registers.
  a_ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) (i_seq_maint_ack & ~req_valid_d2) == '0)
  else $error("maintenance acknowledge without a sequencer request");

  a_clock_change_asleep :
  assert property (@(posedge clk) disable iff (!rst_n)
    |o_phy_clk_chg_req |-> state_r == ST_CLOCK && !any_obligation)
  else $error("clock-change request outside the clock-change step");

  a_yield_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) (yield_r & req_valid) == '0)
  else $error("sequencer request on a yielded subchannel");

  a_no_start_under_obligation :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(any_obligation && state_r != ST_COPY
      && (load || (state_r == ST_FETCH && state_nxt != ST_FETCH))))
  else $error("instruction or quiesce step started while an obligation is open");

  a_no_start_under_urgent_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(any_urgent && state_r == ST_FETCH && state_nxt != ST_FETCH && !load))
  else $error("instruction started while a REF is urgent");

  logic [NUM_SC-1:0] part_early;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      part_early[sc] = part_load[sc] != '0
        && (any_obligation || |urgent[sc] || !i_settled[sc] || pause[sc]);
    end
  end

  a_part_ready :
  assert property (@(posedge clk) disable iff (!rst_n) part_early == '0)
  else $error("command instruction started on a subchannel that is busy or urgent");

  a_no_start_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(any_window && state_r != ST_COPY
      && (load || (state_r == ST_FETCH && state_nxt != ST_FETCH))))
  else $error("instruction or quiesce step started inside a timing-safe window");

  logic [NUM_SC-1:0] srx_req;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      srx_req[sc] = req[sc].valid && req[sc].cmd == CMD_SRX;
    end
  end

  a_no_request_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_r inside {ST_RUN, ST_HOLD} || (req_valid & ~srx_req & i_ts_window) == '0)
  else $error("program or quiesce request inside a timing-safe window");

  a_srx_where_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (srx_req & ~srx_allowed_r) == '0)
  else $error("SRX request where the cadence does not allow one");

  // a REFab request of the step as the mode is switched on is withdrawn in the next cycle
  logic ts_en_d1;

  always_ff @(posedge clk) begin
    ts_en_d1 <= rst_n && i_ts_en;
  end

  a_no_quiesce_refresh_in_timing_safe_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_ts_en && ts_en_d1 && !(state_r inside {ST_RUN, ST_HOLD}) && |req_valid
      && cmd_r == CMD_REFAB))
  else $error("quiesce REFab in timing-safe mode");

  a_no_request_in_dram_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid & ~o_dram_reset_n) == '0)
  else $error("sequencer request while the DRAM reset is asserted");

  a_parked_state :
  assert property (@(posedge clk) disable iff (!rst_n) parked_r == (state_r == ST_UNINIT))
  else $error("parked flag disagrees with the state");

  a_no_request_while_parked :
  assert property (@(posedge clk) disable iff (!rst_n) !(parked_r && req_valid != '0))
  else $error("sequencer request while parked");

  a_no_request_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_r inside {ST_HOLD, ST_SETTLE, ST_CLOCK, ST_OWN, ST_COPY} |-> todo_r == '0)
  else $error("sequencer command left over in a waiting step");
`endif

endmodule
