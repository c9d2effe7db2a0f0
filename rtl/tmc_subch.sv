// One subchannel: queues and scheduler, write buffer, timing engine, ECC, PHY interface, PRAC
// manager and refresh engine
module tmc_subch
  import tmc_pkg::*;
  import tmc_timing_pkg::tmc_delay_t;
  import tmc_timing_pkg::NUM_DELAYS;
(
  input  logic                                               clk,
  input  logic                                               rst_n,
  input  tmc_cfg_t                                           i_cfg,
  input  tmc_timing_t                                        i_tim,
  input  tmc_ref_cfg_t                                       i_ref_cfg,
  input  tmc_prac_cfg_t                                      i_prac_cfg,
  input  logic                                               i_temp_high,
  // power sequencer
  input  tmc_pwr_e          [MAX_RANKS-1:0]                  i_pwr,
  input  tmc_maint_req_t                                     i_seq_maint,
  input  logic                                               i_seq_own,
  input  logic                                               i_seq_yield,
  output logic                                               o_seq_maint_ack,
  input  logic                                               i_dram_reset,
  input  logic                                               i_seq_parked,
  output logic              [MAX_RANKS-1:0]                  o_ref_urgent,
  // command slots as registered onto the PHY
  output tmc_issue_t        [NUM_SLOTS-1:0]                  o_issue,
  output logic              [MAX_RANKS-1:0]                  o_wake,
  output logic              [MAX_RANKS-1:0]                  o_rank_pending,
  output logic                                               o_idle,
  output logic              [MAX_RANKS-1:0]                  o_obligation,
  output logic              [MAX_RANKS-1:0]                  o_quiet,
  output logic              [MAX_RANKS-1:0]                  o_ref_floor,
  output logic              [MAX_RANKS-1:0]                  o_debt_due,
  output logic                                               o_ts_window,
  output logic                                               o_srx_allowed,
  output tmc_maint_status_t                                  o_maint_status,
  output logic                                               o_mrr_valid,
  output logic              [     MR_W-1:0]                  o_mrr_data,
  // RAS
  output logic                                               o_ecc_valid,
  output tmc_err_rec_t                                       o_ecc_rec,
  input  logic                                               i_scrub_rd_valid,
  input  tmc_req_t                                           i_scrub_rd,
  output logic                                               o_scrub_rd_ready,
  output logic                                               o_scrub_ret_valid,
  output tmc_ecc_status_e                                    o_scrub_ret_status,
  output logic              [   LINE_W-1:0]                  o_scrub_ret_data,
  input  logic                                               i_scrub_wr_valid,
  input  tmc_req_t                                           i_scrub_wr,
  input  logic              [   LINE_W-1:0]                  i_scrub_wr_data,
  output logic                                               o_scrub_wr_ready,
  output logic                                               o_scrub_wr_drop,
  output logic              [          1:0]                  o_wr_event_valid,
  output logic              [          1:0][LINE_ADDR_W-1:0] o_wr_event_line,
  // inserts
  input  logic                                               i_rd_ins_valid,
  input  tmc_rd_ins_t                                        i_rd_ins,
  output logic                                               o_rq_ready,
  input  logic                                               i_wr_ins_valid,
  input  tmc_req_t                                           i_wr_ins,
  input  logic              [   LINE_W-1:0]                  i_wr_ins_data,
  input  logic              [   MASK_W-1:0]                  i_wr_ins_mask,
  output logic                                               o_wr_ins_ready,
  // lookup state for the ports
  output logic              [ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] o_wq_line,
  output logic              [ WQ_DEPTH-1:0]                  o_wq_pending,
  output logic              [NUM_BANKS-1:0]                  o_bank_open,
  output logic              [NUM_BANKS-1:0][      ROW_W-1:0] o_bank_row,
  // reorder buffer
  output logic                                               o_hint_valid,
  output logic              [ROB_IDX_W-1:0]                  o_hint_slot,
  output logic                                               o_ret_valid,
  output logic              [ROB_IDX_W-1:0]                  o_ret_slot,
  output logic              [   LINE_W-1:0]                  o_ret_data,
  output logic                                               o_ret_err,
  output logic                                               o_fwd_valid,
  output logic              [ROB_IDX_W-1:0]                  o_fwd_slot,
  output logic              [   LINE_W-1:0]                  o_fwd_data,
  input  logic                                               i_fwd_credit,
  output logic                                               o_err_valid,
  output logic              [ROB_IDX_W-1:0]                  o_err_slot,
  input  logic                                               i_err_ready,
  // PHY
  output tmc_phy_cmd_t      [NUM_SLOTS-1:0]                  o_phy_cmd,
  output logic              [   NUM_UI-1:0][       UI_W-1:0] o_phy_wdata,
  output logic              [   NUM_UI-1:0]                  o_phy_wdata_en,
  input  logic              [   NUM_UI-1:0][       UI_W-1:0] i_phy_rdata,
  input  logic              [   NUM_UI-1:0]                  i_phy_rdata_valid,
  input  logic                                               i_phy_alert,
  output logic                                               o_alert,
  // status
  output tmc_sc_status_t                                     o_status,
  output logic                                               o_settled
);

  tmc_issue_t      [NUM_SLOTS-1:0]                 issue;
  tmc_issue_t      [NUM_SLOTS-1:0]                 issue_r;
  logic            [MAX_RANKS-1:0][NUM_PHASES-1:0] faw_next_mask;
  logic            [MAX_RANKS-1:0]                 faw_next_soon;
  tmc_delay_t                                      delay_next       [NUM_DELAYS];
  logic                                            timing_settled;
  logic            [NUM_BANKS-1:0][NUM_PHASES-1:0] act_mask;
  logic            [NUM_BANKS-1:0][NUM_PHASES-1:0] rd_mask;
  logic            [NUM_BANKS-1:0][NUM_PHASES-1:0] wr_mask;
  logic            [NUM_BANKS-1:0][NUM_PHASES-1:0] pre_mask;
  tmc_rank_mask_t  [MAX_RANKS-1:0]                 rank_mask;
  logic            [NUM_BANKS-1:0]                 act_soon;
  logic            [NUM_BANKS-1:0]                 rd_soon;
  logic            [NUM_BANKS-1:0]                 wr_soon;
  logic            [NUM_BANKS-1:0]                 pre_soon;
  logic            [MAX_RANKS-1:0]                 quiet;

  logic                                            wbuf_ins_valid;
  logic            [ WQ_IDX_W-1:0]                 wbuf_ins_idx;
  logic                                            wbuf_ins_merge;
  logic            [ WQ_DEPTH-1:0]                 wbuf_full;
  logic                                            wbuf_ins_hold;
  logic                                            wbuf_rd_hold;
  logic                                            wbuf_rd_valid;
  logic            [ WQ_IDX_W-1:0]                 wbuf_rd_idx;
  logic                                            wbuf_rd_fwd;
  logic            [ROB_IDX_W-1:0]                 wbuf_rd_slot;
  logic                                            wline_valid;
  logic                                            wline_fwd;
  logic            [ROB_IDX_W-1:0]                 wline_slot;
  logic            [   LINE_W-1:0]                 wline_data;
  logic                                            wline_poison;

  logic                                            enc_valid;
  logic            [  BURST_W-1:0]                 enc_burst;

  logic                                            rd_valid;
  tmc_tag_t                                        rd_tag;
  logic            [  BURST_W-1:0]                 rd_burst;
  logic                                            rd_fenced;
  logic                                            dec_hint_valid;
  tmc_tag_t                                        dec_hint_tag;
  logic                                            dec_valid;
  tmc_tag_t                                        dec_tag;
  logic            [   LINE_W-1:0]                 dec_data;
  tmc_ecc_status_e                                 dec_status;
  logic            [  2*SYM_W-1:0]                 dec_syndrome;
  logic            [          3:0]                 dec_device;
  logic                                            dec_bad;

  logic                                            fill_valid;
  logic                                            alert;
  logic                                            fence;
  logic                                            wq_discard;
  logic                                            timeout;
  logic                                            rdata_unexpected;

  tmc_daddr_t                                      rd_addr;
  tmc_daddr_t                                      dec_addr;
  logic            [          2:0]                 dec_codeword;
  logic                                            wbuf_ins_scrub;
  logic                                            scrub_wr_drop;
  logic            [   PORT_W-1:0]                 act_port;
  logic                                            act_scrub;

  // maintenance
  tmc_maint_src_t                                  prac_req;
  tmc_act_gate_t                                   prac_gate;
  tmc_act_gate_t                                   act_gate;
  logic            [MAX_RANKS-1:0]                 prac_wake;
  logic            [MAX_RANKS-1:0]                 ref_wake;
  logic            [MAX_RANKS-1:0]                 ref_act_block;
  tmc_maint_src_t                                  ref_req;
  tmc_maint_req_t                                  ref_maint;
  tmc_maint_req_t                                  maint;
  tmc_maint_req_t                                  maint_pick;
  tmc_maint_req_t                                  yield_req;
  logic                                            seq_ack_r;
  logic            [MAX_RANKS-1:0]                 abo_start;
  logic                                            maint_ack;
  logic                                            seq_sel;
  logic            [         31:0]                 alert_count;
  logic                                            alert_event;
  logic                                            throttled;
  logic                                            throttle_on;
  logic                                            raa_rfm;
  logic                                            refsb_fallback;
  logic            [MAX_RANKS-1:0][           4:0] ref_debt;
  logic            [MAX_RANKS-1:0]                 ref_tick_near;
  logic            [MAX_RANKS-1:0]                 ref_floor;
  logic                                            ref_hold;

  tmc_prac u_prac (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_cfg        (i_cfg),
    .i_tim        (i_tim),
    .i_prac_cfg   (i_prac_cfg),
    .i_alert      (alert),
    .i_dram_reset (i_dram_reset),
    .i_issue      (issue_r),
    .i_act_port   (act_port),
    .i_act_scrub  (act_scrub),
    .i_pwr        (i_pwr),
    .o_req        (prac_req),
    .o_gate       (prac_gate),
    .o_obligation (o_obligation),
    .o_abo_start  (abo_start),
    .o_wake       (prac_wake),
    .o_ts_window  (o_ts_window),
    .o_srx_allowed(o_srx_allowed),
    .o_alert_count(alert_count),
    .o_alert_event(alert_event),
    .o_throttled  (throttled),
    .o_throttle_on(throttle_on),
    .o_raa_rfm    (raa_rfm)
  );

  // A parked sequencer lets no command out, so its ticks would pile up into lost ones.
  assign ref_hold = i_dram_reset || i_seq_parked;

  tmc_refresh u_refresh (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (i_cfg),
    .i_tim           (i_tim),
    .i_ref_cfg       (i_ref_cfg),
    .i_prac_cfg      (i_prac_cfg),
    .i_temp_high     (i_temp_high),
    .i_hold          (ref_hold),
    .i_issue         (issue_r),
    .i_pwr           (i_pwr),
    .i_rank_pending  (o_rank_pending),
    .o_ref_req       (ref_req),
    .o_act_block     (ref_act_block),
    .o_wake          (ref_wake),
    .o_debt          (ref_debt),
    .o_tick_near     (ref_tick_near),
    .o_floor         (ref_floor),
    .o_refsb_fallback(refsb_fallback)
  );

  // The PRAC and refresh requests meet here rather than inside the refresh engine, so the path
  // from the PRAC manager's request register to the issue stage crosses no third unit.
  tmc_maint_arb u_maint_arb (
    .i_prac_req(prac_req),
    .i_ref_req (ref_req),
    .o_maint   (ref_maint)
  );

  // The sequencer takes the slot whenever it has a request and for as long as it owns the
  // subchannel, which holds the PRAC and refresh requests back. While it yields the subchannel
  // to an open obligation or an urgent REF, only an RFMab to a rank with an open obligation or
  // the REFab of an urgent rank may take the slot, in the usual maintenance order. In
  // timing-safe mode every such request is the PRAC manager's and is served, so the cadence keeps
  // its times while a program waits out the window. The PRAC and refresh requests come from
  // registers of their units, and the sequencer's request, decided from the queues of the same
  // cycle, is registered here on its way to the issue stage. The acknowledge is registered on its
  // way back.
  logic           [MAX_RANKS-1:0] abo_start_d;
  logic           [MAX_RANKS-1:0] refab_hold;
  tmc_maint_req_t                 seq_maint_r;
  logic                           seq_own_r;
  logic                           seq_yield_r;

  assign seq_sel = seq_own_r || seq_maint_r.valid;
  always_comb begin
    logic served;
    served = i_prac_cfg.ts_en || (ref_maint.cmd == CMD_RFMAB && o_obligation[ref_maint.rank])
      || (ref_maint.cmd == CMD_REFAB && ref_act_block[ref_maint.rank]);
    yield_req = ref_maint;
    yield_req.valid = ref_maint.valid && served;
  end

  assign maint_pick  = seq_sel ? seq_maint_r : seq_yield_r ? yield_req : ref_maint;

  // A rank at the pull-in limit takes no REFab from the sequencer. The debt register has seen
  // every REF granted up to two cycles ago, and tRFC or tRFCsb keeps a REF granted in the
  // previous cycle from meeting a second one to its rank, so the gate is exact.
  assign o_ref_floor = ref_floor;

  // A PDE decided now is on the slots three cycles later, so a rank also counts as due while its
  // next tick may come before then. After a copy that lowers tREFI it can tick in every cycle.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_debt_due[r] = $signed(ref_debt[r]) > 0 || ref_tick_near[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_maint_r <= '0;
      seq_own_r   <= 1'b0;
      seq_yield_r <= 1'b0;
      seq_ack_r   <= 1'b0;
      abo_start_d <= '0;
    end else begin
      seq_maint_r <= i_seq_maint;
      seq_own_r   <= i_seq_own;
      seq_yield_r <= i_seq_yield;
      seq_ack_r   <= seq_sel && maint_ack;
      abo_start_d <= abo_start;
    end
  end

  assign o_seq_maint_ack = seq_ack_r;

  // A REFab on the pins in cycle R or R + 1 would not postpone the new window but still keep
  // the rank busy for tRFC, past the deadline. We hold it back in the two cycles before the
  // PRAC manager's request can win the slot. The sequencer's sleep entries and refreshes also
  // step aside for an obligation that opened after its request. While the DRAM reset is
  // asserted nothing is granted, because a yield or a refresh request can still be registered
  // from the cycle before the pin fell.
  assign refab_hold      = abo_start | abo_start_d;

  always_comb begin
    maint = maint_pick;
    if (maint_pick.cmd == CMD_REFAB && refab_hold[maint_pick.rank]) begin
      maint.valid = 1'b0;
    end
    if (seq_sel && maint_pick.cmd inside {CMD_PDE, CMD_SRE, CMD_REFAB} && |o_obligation) begin
      maint.valid = 1'b0;
    end
    if (seq_sel && maint_pick.cmd == CMD_REFAB && ref_floor[maint_pick.rank]) begin
      maint.valid = 1'b0;
    end
    if (i_dram_reset) begin
      maint.valid = 1'b0;
    end
  end

  always_comb begin
    act_gate           = prac_gate;
    act_gate.act_block = prac_gate.act_block | ref_act_block;
  end

  assign o_wake       = prac_wake | ref_wake;

  // The refresh engine blocks the ACTs of a rank exactly while its REF is urgent.
  assign o_ref_urgent = ref_act_block;

  tmc_sched u_sched (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (i_cfg),
    .i_tim           (i_tim),
    .i_rd_ins_valid  (i_rd_ins_valid),
    .i_rd_ins        (i_rd_ins),
    .o_rq_ready      (o_rq_ready),
    .i_wr_ins_valid  (i_wr_ins_valid),
    .i_wr_ins        (i_wr_ins),
    .i_wr_ins_mask   (i_wr_ins_mask),
    .o_wr_ins_ready  (o_wr_ins_ready),
    .i_scrub_rd_valid(i_scrub_rd_valid),
    .i_scrub_rd      (i_scrub_rd),
    .o_scrub_rd_ready(o_scrub_rd_ready),
    .i_scrub_wr_valid(i_scrub_wr_valid),
    .i_scrub_wr      (i_scrub_wr),
    .o_scrub_wr_ready(o_scrub_wr_ready),
    .o_scrub_wr_drop (scrub_wr_drop),
    .o_wbuf_ins_scrub(wbuf_ins_scrub),
    .o_wbuf_ins_valid(wbuf_ins_valid),
    .o_wbuf_ins_idx  (wbuf_ins_idx),
    .o_wbuf_ins_merge(wbuf_ins_merge),
    .i_wbuf_full     (wbuf_full),
    .i_wbuf_ins_hold (wbuf_ins_hold),
    .i_wbuf_rd_hold  (wbuf_rd_hold),
    .o_wbuf_rd_valid (wbuf_rd_valid),
    .o_wbuf_rd_idx   (wbuf_rd_idx),
    .o_wbuf_rd_fwd   (wbuf_rd_fwd),
    .o_wbuf_rd_slot  (wbuf_rd_slot),
    .o_wq_line       (o_wq_line),
    .o_wq_pending    (o_wq_pending),
    .o_bank_open     (o_bank_open),
    .o_bank_row      (o_bank_row),
    .i_act_mask      (act_mask),
    .i_rd_mask       (rd_mask),
    .i_wr_mask       (wr_mask),
    .i_pre_mask      (pre_mask),
    .i_rank_mask     (rank_mask),
    .i_faw_next_mask (faw_next_mask),
    .i_faw_next_soon (faw_next_soon),
    .i_delay_next    (delay_next),
    .i_act_soon      (act_soon),
    .i_rd_soon       (rd_soon),
    .i_wr_soon       (wr_soon),
    .i_pre_soon      (pre_soon),
    .o_issue         (issue),
    .o_act_port      (act_port),
    .o_act_scrub     (act_scrub),
    .o_rank_pending  (o_rank_pending),
    .o_idle          (o_idle),
    .i_fill_valid    (fill_valid),
    .i_fill_idx      (dec_tag.idx[WQ_IDX_W-1:0]),
    .i_fill_ue       (dec_status inside {ECC_UE, ECC_POISON}),
    .i_fill_fenced   (dec_status == ECC_FENCED),
    .i_fwd_credit    (i_fwd_credit),
    .i_fence         (fence),
    .o_err_valid     (o_err_valid),
    .o_err_slot      (o_err_slot),
    .i_err_ready     (i_err_ready),
    .o_wq_discard    (wq_discard),
    .i_maint         (maint),
    .o_maint_ack     (maint_ack),
    .i_gate          (act_gate),
    .i_alert         (alert),
    .i_obligation    (o_obligation)
  );

  tmc_wbuf u_wbuf (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_ins_valid  (wbuf_ins_valid),
    .i_ins_idx    (wbuf_ins_idx),
    .i_ins_merge  (wbuf_ins_merge),
    .i_ins_data   (wbuf_ins_scrub ? i_scrub_wr_data : i_wr_ins_data),
    .i_ins_mask   (wbuf_ins_scrub ? '1 : i_wr_ins_mask),
    .i_fill_valid (fill_valid && dec_status != ECC_FENCED),
    .i_fill_idx   (dec_tag.idx[WQ_IDX_W-1:0]),
    .i_fill_data  (dec_data),
    .i_fill_poison(dec_status inside {ECC_UE, ECC_POISON}),
    .i_rd_valid   (wbuf_rd_valid),
    .i_rd_idx     (wbuf_rd_idx),
    .i_rd_fwd     (wbuf_rd_fwd),
    .i_rd_slot    (wbuf_rd_slot),
    .o_rd_valid   (wline_valid),
    .o_rd_fwd     (wline_fwd),
    .o_rd_slot    (wline_slot),
    .o_rd_data    (wline_data),
    .o_rd_poison  (wline_poison),
    .o_full       (wbuf_full),
    .o_ins_hold   (wbuf_ins_hold),
    .o_rd_hold    (wbuf_rd_hold)
  );

  tmc_timing u_timing (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_cfg          (i_cfg),
    .i_tim          (i_tim),
    .i_issue        (issue_r),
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
    .o_settled      (timing_settled)
  );

  // The engine has not seen the slots on the PHY yet.
  assign o_settled = timing_settled && !issue_r[0].cmd.valid && !issue_r[1].cmd.valid;

  tmc_ecc_enc u_ecc_enc (
    .clk     (clk),
    .rst_n   (rst_n),
    .i_cfg   (i_cfg),
    .i_valid (wline_valid && !wline_fwd),
    .i_data  (wline_data),
    .i_poison(wline_poison),
    .o_valid (enc_valid),
    .o_burst (enc_burst)
  );

  tmc_phy_if u_phy_if (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_cfg             (i_cfg),
    .i_tim             (i_tim),
    .i_issue           (issue),
    .o_issue           (issue_r),
    .i_wr_burst_valid  (enc_valid),
    .i_wr_burst        (enc_burst),
    .o_phy_cmd         (o_phy_cmd),
    .o_phy_wdata       (o_phy_wdata),
    .o_phy_wdata_en    (o_phy_wdata_en),
    .i_phy_rdata       (i_phy_rdata),
    .i_phy_rdata_valid (i_phy_rdata_valid),
    .i_phy_alert       (i_phy_alert),
    .o_rd_valid        (rd_valid),
    .o_rd_tag          (rd_tag),
    .o_rd_addr         (rd_addr),
    .o_rd_burst        (rd_burst),
    .o_rd_fenced       (rd_fenced),
    .o_alert           (alert),
    .o_fence           (fence),
    .o_timeout         (timeout),
    .o_rdata_unexpected(rdata_unexpected)
  );

  tmc_ecc_dec u_ecc_dec (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_cfg       (i_cfg),
    .i_valid     (rd_valid),
    .i_tag       (rd_tag),
    .i_addr      (rd_addr),
    .i_burst     (rd_burst),
    .i_fenced    (rd_fenced),
    .o_hint_valid(dec_hint_valid),
    .o_hint_tag  (dec_hint_tag),
    .o_valid     (dec_valid),
    .o_tag       (dec_tag),
    .o_addr      (dec_addr),
    .o_codeword  (dec_codeword),
    .o_data      (dec_data),
    .o_status    (dec_status),
    .o_syndrome  (dec_syndrome),
    .o_device    (dec_device)
  );

  // return routing by read kind
  assign dec_bad = dec_status inside {ECC_UE, ECC_POISON, ECC_FENCED};
  assign fill_valid = dec_valid && dec_tag.kind == RD_RMW;

  assign o_hint_valid = dec_hint_valid && dec_hint_tag.kind == RD_HOST;
  assign o_hint_slot = dec_hint_tag.idx;
  assign o_ret_valid = dec_valid && dec_tag.kind == RD_HOST;
  assign o_ret_slot = dec_tag.idx;
  assign o_ret_data = dec_data;
  assign o_ret_err = dec_bad;

  assign o_fwd_valid = wline_valid && wline_fwd;
  assign o_fwd_slot = wline_slot;
  assign o_fwd_data = wline_data;

  assign o_issue = issue_r;
  assign o_alert = alert;
  assign o_quiet = quiet;

  // MRR data is raw UI 0 of the burst, ahead of the decoder
  assign o_mrr_valid = rd_valid && rd_tag.kind == RD_MRR && !rd_fenced;
  assign o_mrr_data = rd_burst[MR_W-1:0];

  // RAS events
  assign o_ecc_valid               = dec_valid && dec_tag.kind != RD_MRR &&
    dec_status inside {ECC_CE, ECC_UE, ECC_POISON};
  always_comb begin
    o_ecc_rec          = '0;
    o_ecc_rec.valid    = o_ecc_valid;
    o_ecc_rec.kind     = dec_status;
    o_ecc_rec.scrub    = dec_tag.kind == RD_SCRUB;
    o_ecc_rec.addr     = dec_addr;
    o_ecc_rec.codeword = dec_codeword;
    o_ecc_rec.syndrome = dec_syndrome;
    o_ecc_rec.device   = dec_device;
  end

  assign o_scrub_wr_drop     = scrub_wr_drop;

  assign o_scrub_ret_valid   = dec_valid && dec_tag.kind == RD_SCRUB;
  assign o_scrub_ret_status  = dec_status;
  assign o_scrub_ret_data    = dec_data;

  // writes seen by the scrubber: host insert, then WR issue
  assign o_wr_event_valid[0] = wbuf_ins_valid && !wbuf_ins_scrub;
  assign o_wr_event_line[0]  = i_wr_ins.line;
  assign o_wr_event_valid[1] = wbuf_rd_valid && !wbuf_rd_fwd;
  assign o_wr_event_line[1]  = o_wq_line[wbuf_rd_idx];

  always_comb begin
    o_maint_status                = '0;
    o_maint_status.alert_count    = alert_count;
    o_maint_status.alert_event    = alert_event;
    o_maint_status.throttled      = throttled;
    o_maint_status.throttle_on    = throttle_on;
    o_maint_status.obligation     = o_obligation;
    o_maint_status.raa_rfm        = raa_rfm;
    o_maint_status.refsb_fallback = refsb_fallback;
    o_maint_status.ref_debt       = ref_debt;
  end

  assign o_status.phy_timeout      = timeout;
  assign o_status.fenced           = fence;
  assign o_status.wq_discard       = wq_discard;
  assign o_status.rdata_unexpected = rdata_unexpected;

`ifndef SYNTHESIS
  a_no_command_in_dram_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_dram_reset |-> !o_phy_cmd[0].valid && !o_phy_cmd[1].valid)
  else $error("command on the PHY while the DRAM reset is asserted");

  a_no_command_while_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_seq_parked |-> !o_phy_cmd[0].valid && !o_phy_cmd[1].valid)
  else $error("command on the PHY while the sequencer is parked");
`endif

endmodule
