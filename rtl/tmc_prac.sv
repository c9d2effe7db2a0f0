// PRAC and ABO manager of one subchannel
//
// Each rising edge of the registered Alert bit opens an ABO window on every awake rank, kept
// by one tmc_prac_abo per rank, and the windows turn into one registered maintenance request
// (RFMab, with drain once the cut-offs have passed) and the ACT and column gates. The timing-
// safe cadence, the RAA counters and the Alert-rate throttle sit beside them and share the
// request register. Everything the issue stage sees is a flop or an OR of flops. We take the
// command slots from the PHY interface's register, so we see the commands of the cycle that is
// on the pins, and each ACT gate also comes as it will stand after one more ACT we have not
// seen yet. The issue stage picks between the two.
module tmc_prac
  import tmc_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  // only the rank count is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_cfg_t                       i_cfg,
  // only the fields the cut-offs and busy times need
  input  tmc_timing_t                    i_tim,
  /* verilator lint_on UNUSEDSIGNAL */
  input  tmc_prac_cfg_t                  i_prac_cfg,
  input  logic                           i_alert,
  input  logic                           i_dram_reset,
  input  tmc_issue_t     [NUM_SLOTS-1:0] i_issue,
  input  logic           [   PORT_W-1:0] i_act_port,
  input  logic                           i_act_scrub,
  input  tmc_pwr_e       [MAX_RANKS-1:0] i_pwr,
  output tmc_maint_src_t                 o_req,
  output tmc_act_gate_t                  o_gate,
  output logic           [MAX_RANKS-1:0] o_obligation,
  output logic           [MAX_RANKS-1:0] o_abo_start,
  output logic           [MAX_RANKS-1:0] o_wake,
  output logic                           o_ts_window,
  output logic                           o_srx_allowed,
  output logic           [         31:0] o_alert_count,
  output logic                           o_alert_event,
  output logic                           o_throttled,
  output logic                           o_throttle_on,
  output logic                           o_raa_rfm
);

  // Cut-offs stop commands this many CK before the deadline. It covers one cycle of the ranks
  // taking turns plus a column command on the CA bus, once before the PREab and once before
  // the RFMab, with a cycle to spare, which the PREab now spends waiting a cycle after the last
  // command to its rank. The gates and the request are used a cycle after the commands they
  // were formed from were on the pins, and the drain also covers the PREab's wait.
  localparam int MARGIN_CK = 48;
  localparam int GATE_LAG_CK = NUM_PHASES;
  localparam int DRAIN_LAG_CK = 2 * NUM_PHASES;
  localparam int LEFT_W = 15;
  localparam int CUT_W = TIM_W + 2;

  // Alert edge and counters
  logic                                        alert_r;
  logic                                        rise;
  logic                                        start;
  logic           [         31:0]              alert_count_r;
  logic                                        alert_event_r;

  // cut-offs from the active timing set
  logic           [    CUT_W-1:0]              act_cut;
  logic           [    CUT_W-1:0]              rd_cut;
  logic           [    CUT_W-1:0]              wr_cut;
  logic           [    CUT_W-1:0]              min_cut;
  logic signed    [   LEFT_W-1:0]              act_thr_r;
  logic signed    [   LEFT_W-1:0]              rd_thr_r;
  logic signed    [   LEFT_W-1:0]              wr_thr_r;
  logic signed    [   LEFT_W-1:0]              drain_thr_r;

  // commands of this cycle per rank
  logic           [MAX_RANKS-1:0]              act;
  logic           [MAX_RANKS-1:0]              rfm;
  logic           [MAX_RANKS-1:0]              refab;
  logic           [MAX_RANKS-1:0]              prea;
  logic           [MAX_RANKS-1:0]              srx;
  logic           [MAX_RANKS-1:0][PHASE_W-1:0] phase;
  logic                                        any_act;

  // per-rank windows
  logic           [MAX_RANKS-1:0]              ranks;
  tmc_pwr_e       [MAX_RANKS-1:0]              abo_pwr;
  logic           [MAX_RANKS-1:0]              rank_start;
  logic           [MAX_RANKS-1:0]              start_r;
  logic           [MAX_RANKS-1:0]              rank_open;
  logic           [MAX_RANKS-1:0]              start_block;
  logic           [          2:0]              count;
  logic           [          2:0]              start_count_r;
  logic           [          1:0]              start_limit_r;
  logic           [MAX_RANKS-1:0]              abo_need;
  logic           [MAX_RANKS-1:0]              abo_first;
  logic           [MAX_RANKS-1:0]              abo_need_nxt;
  logic           [MAX_RANKS-1:0]              abo_due_nxt;
  logic           [MAX_RANKS-1:0]              abo_drain_nxt;
  logic           [MAX_RANKS-1:0]              abo_act_block;
  logic           [MAX_RANKS-1:0]              abo_act_block_next;
  logic           [MAX_RANKS-1:0]              abo_open_block;
  logic           [MAX_RANKS-1:0]              abo_open_next;
  logic           [NUM_PORTS-1:0]              port_block_next;
  logic           [MAX_RANKS-1:0]              abo_rd_block;
  logic           [MAX_RANKS-1:0]              abo_wr_block;
  logic           [MAX_RANKS-1:0]              obligation_r;
  logic           [MAX_RANKS-1:0]              wake_r;
  logic           [MAX_RANKS-1:0]              drain_r;

  // other sources
  logic                                        cad_window;
  logic                                        cad_valid;
  tmc_cmd_e                                    cad_cmd;
  logic           [   RANK_W-1:0]              cad_rank;
  logic           [MAX_RANKS-1:0]              cad_wake;
  logic                                        window_r;
  logic                                        window_on;
  logic           [MAX_RANKS-1:0]              raa_need;
  logic           [MAX_RANKS-1:0]              raa_ready;
  logic           [NUM_BANKS-1:0]              raa_block;
  logic           [NUM_PORTS-1:0]              port_block;

  // request
  logic           [MAX_RANKS-1:0]              abo_ready;
  logic                                        turn_r;
  logic           [   RANK_W-1:0]              abo_rank;
  tmc_maint_src_t                              req_nxt;
  tmc_maint_src_t                              req_r;

  assign ranks = i_cfg.two_ranks ? 2'b11 : 2'b01;
  assign count = i_prac_cfg.rfm_count inside {3'd1, 3'd2} ? i_prac_cfg.rfm_count : 3'd4;

  // Alert edge. The pin was registered once in the PHY interface and every command we issue
  // is registered once more on its way out, so the commands issued in the cycle that sees the
  // edge (A + 1) are on the pins in cycle R = A + 2. We see them in R as well, so the window
  // opens a cycle after the edge, and the gates cover A + 1 and R until then. Each Alert keeps
  // the RFM count and ACT limit read in A + 1, like prac_en, so a write whose access phase is
  // in A + 1 or later applies to later Alerts only. They are registered for R.
  assign rise  = i_alert && !alert_r;
  assign start = rise && i_prac_cfg.prac_en && !i_dram_reset;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      // An SRX on the pins now wakes the rank before 8R, although i_pwr shows it only in R.
      rank_start[r] = start && ranks[r] && (i_pwr[r] != PWR_SR || srx[r]);
      // The power state we see in R includes an SRE issued in the cycle before the edge.
      rank_open[r]  = start_r[r] && i_pwr[r] != PWR_SR && !i_dram_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alert_r       <= 1'b0;
      alert_count_r <= '0;
      alert_event_r <= 1'b0;
      start_r       <= '0;
      start_count_r <= '0;
      start_limit_r <= '0;
    end else begin
      alert_r       <= i_alert;
      start_r       <= {MAX_RANKS{start}} & ranks;
      start_count_r <= count;
      start_limit_r <= i_prac_cfg.act_limit;
      alert_count_r <= alert_count_r + 32'(rise);
      alert_event_r <= rise;
    end
  end

  assign o_alert_count = alert_count_r;
  assign o_alert_event = alert_event_r;

  // cut-offs, registered from the active set
  assign act_cut = CUT_W'(i_tim.t_ras) + CUT_W'(i_tim.t_rp) > CUT_W'(i_tim.t_rc) ?
    CUT_W'(i_tim.t_ras) + CUT_W'(i_tim.t_rp) : CUT_W'(i_tim.t_rc);
  assign rd_cut = CUT_W'(i_tim.t_rtp) + CUT_W'(i_tim.t_rp);
  assign wr_cut = CUT_W'(i_tim.cwl) + CUT_W'(8) + CUT_W'(i_tim.t_wr) + CUT_W'(i_tim.t_rp);

  always_comb begin
    min_cut = act_cut;
    if (rd_cut < min_cut) begin
      min_cut = rd_cut;
    end
    if (wr_cut < min_cut) begin
      min_cut = wr_cut;
    end
  end

  // A command in the next cycle may sit at phase 7, hence the 7 in every threshold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_thr_r   <= '0;
      rd_thr_r    <= '0;
      wr_thr_r    <= '0;
      drain_thr_r <= '0;
    end else begin
      act_thr_r   <= LEFT_W'(act_cut) + LEFT_W'(7 + MARGIN_CK + GATE_LAG_CK);
      rd_thr_r    <= LEFT_W'(rd_cut) + LEFT_W'(7 + MARGIN_CK + GATE_LAG_CK);
      wr_thr_r    <= LEFT_W'(wr_cut) + LEFT_W'(7 + MARGIN_CK + GATE_LAG_CK);
      drain_thr_r <= LEFT_W'(min_cut) + LEFT_W'(7 + MARGIN_CK + 24 + DRAIN_LAG_CK);
    end
  end

  // command decode
  always_comb begin
    act     = '0;
    rfm     = '0;
    refab   = '0;
    prea    = '0;
    srx     = '0;
    phase   = '0;
    any_act = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_issue[s].cmd.valid) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          if (i_issue[s].cmd.rank == RANK_W'(r)) begin
            unique case (i_issue[s].cmd.cmd)
              CMD_ACT:   act[r] = 1'b1;
              CMD_RFMAB: rfm[r] = 1'b1;
              CMD_REFAB: refab[r] = 1'b1;
              CMD_PREAB: prea[r] = 1'b1;
              CMD_SRX:   srx[r] = 1'b1;
              default:   ;
            endcase
            if (i_issue[s].cmd.cmd inside {CMD_RFMAB, CMD_REFAB, CMD_SRX}) begin
              phase[r] = i_issue[s].cmd.phase;
            end
          end
        end
        any_act |= i_issue[s].cmd.cmd == CMD_ACT;
      end
    end
  end

  // While the DRAM reset is asserted, every window is shown a rank in self-refresh, so it drops
  // its obligation and opens no new one. A device in reset loses its row counts, so nothing of
  // an earlier Alert is left to answer.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      abo_pwr[r] = i_dram_reset ? PWR_SR : i_pwr[r];
    end
  end

  // ABO windows
  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_abo
    tmc_prac_abo #(
      .LEFT_W(LEFT_W)
    ) u_abo (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_start         (start_r[r]),
      .i_count         (start_count_r),
      .i_limit         (start_limit_r),
      .i_limit_now     (i_prac_cfg.act_limit),
      .i_t_abo         (i_tim.t_abo),
      .i_t_rfc         (i_tim.t_rfc),
      .i_t_rfm         (i_tim.t_rfm),
      .i_t_xs          (i_tim.t_xs),
      .i_act_thr       (act_thr_r),
      .i_rd_thr        (rd_thr_r),
      .i_wr_thr        (wr_thr_r),
      .i_drain_thr     (drain_thr_r),
      .i_pwr           (abo_pwr[r]),
      .i_act           (act[r]),
      .i_rfm           (rfm[r]),
      .i_refab         (refab[r]),
      .i_srx           (srx[r]),
      .i_phase         (phase[r]),
      .o_need          (abo_need[r]),
      .o_first         (abo_first[r]),
      .o_need_nxt      (abo_need_nxt[r]),
      .o_due_nxt       (abo_due_nxt[r]),
      .o_drain_nxt     (abo_drain_nxt[r]),
      .o_act_block     (abo_act_block[r]),
      .o_act_block_next(abo_act_block_next[r]),
      .o_open_block    (abo_open_block[r]),
      .o_open_next     (abo_open_next[r]),
      .o_rd_block      (abo_rd_block[r]),
      .o_wr_block      (abo_wr_block[r])
    );
  end

  // timing-safe cadence
  tmc_prac_cadence u_cadence (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_two_ranks    (i_cfg.two_ranks),
    .i_enable       (i_prac_cfg.ts_en),
    .i_period       (i_prac_cfg.ts_period),
    .i_lead         (i_prac_cfg.ts_lead),
    .i_ref_every    (i_prac_cfg.ts_ref_every),
    .i_count        (count),
    .i_t_rfm        (i_tim.t_rfm),
    .i_pwr          (i_pwr),
    .i_obligation   (|o_obligation),
    .i_prea         (prea),
    .i_rfm          (rfm),
    .i_refab        (refab),
    .o_window       (cad_window),
    .o_ts_window    (o_ts_window),
    .o_srx_allowed  (o_srx_allowed),
    .o_req_valid_nxt(cad_valid),
    .o_req_cmd_nxt  (cad_cmd),
    .o_req_rank_nxt (cad_rank),
    .o_wake         (cad_wake)
  );

  // RAA counters
  tmc_prac_raa u_raa (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_enable   (i_prac_cfg.raa_en && !i_dram_reset),
    .i_imt      (i_prac_cfg.raa_imt),
    .i_mmt      (i_prac_cfg.raa_mmt),
    .i_rfm_dec  (i_prac_cfg.raa_rfm_dec),
    .i_ref_dec  (i_prac_cfg.raa_ref_dec),
    .i_issue    (i_issue),
    .o_need     (raa_need),
    .o_act_block(raa_block),
    .o_rfm_event(o_raa_rfm)
  );

  // Alert-rate throttle
  tmc_prac_throttle u_throttle (
    .clk              (clk),
    .rst_n            (rst_n),
    .i_enable         (i_prac_cfg.thr_en),
    .i_interval       (i_prac_cfg.thr_interval),
    .i_alerts         (i_prac_cfg.thr_alerts),
    .i_budget         (i_prac_cfg.thr_budget),
    .i_alert          (rise),
    .i_act            (any_act && !i_act_scrub),
    .i_act_port       (i_act_port),
    .o_port_block     (port_block),
    .o_port_block_next(port_block_next),
    .o_throttled      (o_throttled),
    .o_throttle_on    (o_throttle_on)
  );

  // Request choice. ABO ranks take turns every cycle, because we cannot see which one the
  // timing engine would let through first. A rank in power-down is woken instead.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      abo_ready[r] = abo_need_nxt[r] && i_pwr[r] == PWR_AWAKE;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      // The need flag is a cycle old, so an RFMab on the slots now has not cleared it yet.
      raa_ready[r] = raa_need[r] && !rfm[r] && ranks[r] && i_pwr[r] == PWR_AWAKE;
    end
    abo_rank = abo_ready[1] && (turn_r || !abo_ready[0]) ? RANK_W'(1) : RANK_W'(0);
  end

  always_comb begin
    req_nxt = '0;
    if (|abo_ready) begin
      req_nxt.req.valid = 1'b1;
      req_nxt.req.cmd   = CMD_RFMAB;
      req_nxt.req.rank  = abo_rank;
      req_nxt.req.drain = abo_drain_nxt[abo_rank];
      // Once no first RFMab is due, the rest of the sequences has no deadline. It then goes
      // below urgent refresh, so that back-to-back Alerts cannot hold a due REFab off for a
      // whole tREFI.
      req_nxt.pri       = |abo_due_nxt ? MPRI_ABO : MPRI_CADENCE;
    end else if (cad_valid) begin
      req_nxt.req.valid = 1'b1;
      req_nxt.req.cmd   = cad_cmd;
      req_nxt.req.rank  = cad_rank;
      req_nxt.req.drain = 1'b1;
      req_nxt.pri       = MPRI_CADENCE;
    end else if (|raa_ready && !i_prac_cfg.ts_en) begin
      req_nxt.req.valid = 1'b1;
      req_nxt.req.cmd   = CMD_RFMAB;
      req_nxt.req.rank  = raa_ready[0] ? RANK_W'(0) : RANK_W'(1);
      req_nxt.req.drain = 1'b1;
      req_nxt.pri       = MPRI_RAA;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_r       <= 1'b0;
      req_r        <= '0;
      window_r     <= 1'b0;
      obligation_r <= '0;
      wake_r       <= '0;
      drain_r      <= '0;
    end else begin
      turn_r   <= !turn_r;
      req_r    <= req_nxt;
      window_r <= cad_window;
      drain_r  <= abo_drain_nxt & ranks;
      for (int r = 0; r < MAX_RANKS; r++) begin
        obligation_r[r] <= ranks[r] && (abo_need[r] || abo_need_nxt[r]) && abo_pwr[r] != PWR_SR;
        wake_r[r] <= cad_wake[r] ||
          (ranks[r] && i_pwr[r] == PWR_PD && (abo_need[r] || abo_need_nxt[r]));
      end
    end
  end

  assign o_req        = req_r;
  // The start cycle is shown at once so that no SRE, PDE or REFab goes out in cycle R.
  assign o_obligation = (obligation_r | rank_start | rank_open) & {MAX_RANKS{!i_dram_reset}};
  assign o_abo_start  = rank_start;
  assign o_wake       = wake_r;

  // Gates. In A + 1 the window counts no ACT yet, and the one issued before is on the pins
  // ahead of it. In R it holds the ACT issued in A + 1, which is the one we have not seen.
  // Both use the limit read in A + 1: the live field in A + 1, and in R the window's gates
  // registered from it, which also hold the count of an earlier Alert still waiting.
  assign start_block  = rank_start & {MAX_RANKS{i_prac_cfg.act_limit == 2'd0}};

  // Clearing ts_en opens the window at once.
  assign window_on    = window_r && i_prac_cfg.ts_en;

  always_comb begin
    o_gate = '0;
    // no PREpb to a drained rank
    o_gate.pre_block = drain_r | {MAX_RANKS{window_on}};
    o_gate.act_block           = abo_act_block | start_block |
      (rank_open & abo_open_block) | {MAX_RANKS{window_on}};
    o_gate.act_block_next      = abo_act_block_next | start_block |
      (rank_open & abo_open_next) | {MAX_RANKS{window_on}};
    o_gate.rd_block = abo_rd_block | {MAX_RANKS{window_on}};
    o_gate.wr_block = abo_wr_block | {MAX_RANKS{window_on}};
    o_gate.bank_act_block = raa_block;
    o_gate.port_act_block = port_block;
    o_gate.port_act_block_next = port_block_next;
  end

`ifndef SYNTHESIS
  // A command we see now issued in the previous cycle, against that cycle's gates.
  // verilator lint_off UNUSEDSIGNAL
  // the rank gates only
  tmc_act_gate_t                 gate_d;
  // verilator lint_on UNUSEDSIGNAL
  logic          [MAX_RANKS-1:0] act_d;
  logic                          gate_d_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_d       <= '0;
      act_d        <= '0;
      gate_d_valid <= 1'b0;
    end else begin
      gate_d       <= o_gate;
      act_d        <= act;
      gate_d_valid <= 1'b1;
    end
  end

  a_act_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    gate_d_valid |-> !(|(act & (gate_d.act_block | (act_d & gate_d.act_block_next)))))
  else $error("ACT to a rank whose gate is closed");

  a_rd_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_issue[0].cmd.valid && i_issue[0].cmd.cmd inside {CMD_RD, CMD_RDA} &&
      gate_d.rd_block[i_issue[0].cmd.rank]))
  else $error("read to a rank whose gate is closed");

  a_wr_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_issue[0].cmd.valid && i_issue[0].cmd.cmd inside {CMD_WR, CMD_WRA} &&
      gate_d.wr_block[i_issue[0].cmd.rank]))
  else $error("write to a rank whose gate is closed");

  a_req_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_r.req.valid && i_pwr[req_r.req.rank] == PWR_SR))
  else $error("maintenance request to a rank in self-refresh");

  a_obligation_gates_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(|(abo_need & abo_first & ~o_gate.act_block)))
  else $error("ACT gate open inside an RFM sequence");
`endif

endmodule
