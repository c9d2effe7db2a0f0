// Per-subchannel command queues and three-stage scheduler
//
// Reads and writes wait in their own queues. Stage 1 registers which entries could issue
// soon, stage 2 picks a column and a row candidate by class and age, and stage 3 re-checks
// them against the live bank state and timing masks and issues up to two commands. This
// level holds the write batch state, chooses between the two queues' candidates, and lets a
// read inserted into an idle queue skip straight to stage 3.
module tmc_sched
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
  import tmc_timing_pkg::tmc_delay_t;
  import tmc_timing_pkg::NUM_DELAYS;
(
  input  logic                                            clk,
  input  logic                                            rst_n,
  input  tmc_cfg_t                                        i_cfg,
  input  tmc_timing_t                                     i_tim,
  // read insert
  input  logic                                            i_rd_ins_valid,
  input  tmc_rd_ins_t                                     i_rd_ins,
  output logic                                            o_rq_ready,
  // write insert
  input  logic                                            i_wr_ins_valid,
  input  tmc_req_t                                        i_wr_ins,
  input  logic           [   MASK_W-1:0]                  i_wr_ins_mask,
  output logic                                            o_wr_ins_ready,
  // scrub read and write-back
  input  logic                                            i_scrub_rd_valid,
  input  tmc_req_t                                        i_scrub_rd,
  output logic                                            o_scrub_rd_ready,
  input  logic                                            i_scrub_wr_valid,
  input  tmc_req_t                                        i_scrub_wr,
  output logic                                            o_scrub_wr_ready,
  output logic                                            o_scrub_wr_drop,
  // write buffer control
  output logic                                            o_wbuf_ins_valid,
  output logic           [ WQ_IDX_W-1:0]                  o_wbuf_ins_idx,
  output logic                                            o_wbuf_ins_merge,
  output logic                                            o_wbuf_ins_scrub,
  input  logic           [ WQ_DEPTH-1:0]                  i_wbuf_full,
  input  logic                                            i_wbuf_ins_hold,
  input  logic                                            i_wbuf_rd_hold,
  output logic                                            o_wbuf_rd_valid,
  output logic           [ WQ_IDX_W-1:0]                  o_wbuf_rd_idx,
  output logic                                            o_wbuf_rd_fwd,
  output logic           [ROB_IDX_W-1:0]                  o_wbuf_rd_slot,
  // lookup state for the ports
  output logic           [ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] o_wq_line,
  output logic           [ WQ_DEPTH-1:0]                  o_wq_pending,
  output logic           [NUM_BANKS-1:0]                  o_bank_open,
  output logic           [NUM_BANKS-1:0][      ROW_W-1:0] o_bank_row,
  // timing engine
  input  logic           [NUM_BANKS-1:0][ NUM_PHASES-1:0] i_act_mask,
  input  logic           [NUM_BANKS-1:0][ NUM_PHASES-1:0] i_rd_mask,
  input  logic           [NUM_BANKS-1:0][ NUM_PHASES-1:0] i_wr_mask,
  input  logic           [NUM_BANKS-1:0][ NUM_PHASES-1:0] i_pre_mask,
  input  tmc_rank_mask_t [MAX_RANKS-1:0]                  i_rank_mask,
  input  logic           [MAX_RANKS-1:0][ NUM_PHASES-1:0] i_faw_next_mask,
  input  logic           [MAX_RANKS-1:0]                  i_faw_next_soon,
  input  tmc_delay_t                                      i_delay_next    [NUM_DELAYS],
  input  logic           [NUM_BANKS-1:0]                  i_act_soon,
  input  logic           [NUM_BANKS-1:0]                  i_rd_soon,
  input  logic           [NUM_BANKS-1:0]                  i_wr_soon,
  input  logic           [NUM_BANKS-1:0]                  i_pre_soon,
  // issue
  output tmc_issue_t     [NUM_SLOTS-1:0]                  o_issue,
  output logic           [   PORT_W-1:0]                  o_act_port,
  output logic                                            o_act_scrub,
  output logic           [MAX_RANKS-1:0]                  o_rank_pending,
  output logic                                            o_idle,
  // RMW fill result
  input  logic                                            i_fill_valid,
  input  logic           [ WQ_IDX_W-1:0]                  i_fill_idx,
  input  logic                                            i_fill_ue,
  input  logic                                            i_fill_fenced,
  // forward buffer credit
  input  logic                                            i_fwd_credit,
  // PHY timeout fence
  input  logic                                            i_fence,
  output logic                                            o_err_valid,
  output logic           [ROB_IDX_W-1:0]                  o_err_slot,
  input  logic                                            i_err_ready,
  output logic                                            o_wq_discard,
  // maintenance
  input  tmc_maint_req_t                                  i_maint,
  output logic                                            o_maint_ack,
  input  tmc_act_gate_t                                   i_gate,
  // registered Alert and open obligations, for self-refresh and power-down entry
  input  logic                                            i_alert,
  input  logic           [MAX_RANKS-1:0]                  i_obligation
);

  logic                                               rd_ins;
  logic                                               scrub_rd_ins;
  logic                                               rq_ins_valid;
  logic             [  MAX_RANKS-1:0]                 pending_r;
  tmc_rd_ins_t                                        rq_ins;
  tmc_req_t                                           scrub_rd_req;
  tmc_req_t                                           scrub_wr_req;
  logic             [LINE_ADDR_W-1:0]                 wins_line;
  logic             [      AGE_W-1:0]                 now_r;
  logic             [      AGE_W-1:0]                 age_due;
  logic                                               late_tie;
  logic                                               bypass_cur_r;
  logic                                               rq_ready;
  logic                                               rq_free;
  logic             [  MAX_RANKS-1:0]                 rq_rank_busy;
  logic             [  MAX_RANKS-1:0]                 wq_rank_busy;
  logic                                               wq_empty;
  logic                                               credits_home;
  logic                                               wins_valid;
  logic             [   WQ_IDX_W-1:0]                 wins_idx;
  logic                                               wq_discard;
  logic             [   WQ_DEPTH-1:0]                 wq_fwd_ok;
  logic             [   WQ_DEPTH-1:0]                 wq_pending;
  logic             [   RQ_DEPTH-1:0]                 rq_alloc_oh;
  logic             [   RQ_DEPTH-1:0]                 rq_col_base;
  logic             [   RQ_DEPTH-1:0]                 rq_row_base;
  logic             [   RQ_DEPTH-1:0]                 rq_aged_entries;
  logic             [   RQ_DEPTH-1:0]                 rq_qos_high;
  logic             [   RQ_DEPTH-1:0]                 rq_same_bg;
  logic             [   RQ_DEPTH-1:0]                 rq_row_same_bg;
  logic             [   RQ_DEPTH-1:0]                 rq_tied;
  logic             [   RQ_DEPTH-1:0]                 rq_scrub;
  tmc_daddr_t                                         rq_addr         [RQ_DEPTH];
  logic             [     PORT_W-1:0]                 rq_port         [RQ_DEPTH];
  logic             [  ROB_IDX_W-1:0]                 rq_slot         [RQ_DEPTH];
  logic             [   WQ_IDX_W-1:0]                 rq_tie          [RQ_DEPTH];
  logic             [            1:0][  RQ_DEPTH-1:0] rq_pick;

  tmc_sched_event_t [  NUM_SLOTS-1:0]                 sched_event;
  logic             [  NUM_BANKS-1:0]                 miss_ok;
  logic             [  NUM_BANKS-1:0]                 claimed;
  logic             [  NUM_BANKS-1:0]                 act_ok;
  logic             [  NUM_BANKS-1:0]                 rd_soon;
  logic             [  NUM_BANKS-1:0]                 wr_soon;
  logic             [  NUM_BANKS-1:0]                 ahead_rd;
  logic             [  NUM_BANKS-1:0]                 ahead_wr;
  logic                                               credit_ok;
  logic                                               close_valid;
  logic             [ BANK_IDX_W-1:0]                 close_bank;
  logic                                               drain_valid;
  logic             [     RANK_W-1:0]                 drain_rank;

  tmc_col_cand_t    [   NUM_CAND-1:0]                 rq_col;
  tmc_row_cand_t    [   NUM_CAND-1:0]                 rq_row;
  tmc_col_cand_t                                      rq_bypass;
  tmc_col_cand_t    [   NUM_CAND-1:0]                 wq_col;
  tmc_row_cand_t    [   NUM_CAND-1:0]                 wq_row;
  tmc_col_cand_t    [   NUM_CAND-1:0]                 col_nxt;
  tmc_row_cand_t    [   NUM_CAND-1:0]                 row_nxt;
  logic             [   NUM_CAND-1:0][ NUM_BANKS-1:0] rq_col_oh;
  logic             [   NUM_CAND-1:0][ NUM_BANKS-1:0] wq_col_oh;
  logic             [   NUM_CAND-1:0][ NUM_BANKS-1:0] rq_row_oh;
  logic             [   NUM_CAND-1:0][ NUM_BANKS-1:0] wq_row_oh;
  logic             [  NUM_BANKS-1:0]                 bypass_oh;
  logic             [   NUM_CAND-1:0][ NUM_BANKS-1:0] col_oh_nxt;
  logic             [   NUM_CAND-1:0][ NUM_BANKS-1:0] row_oh_nxt;
  // only the bank and index fields of the stage 3 candidates feed the queue checks
  /* verilator lint_off UNUSEDSIGNAL */
  tmc_col_cand_t    [   NUM_CAND-1:0]                 col_cand;
  tmc_row_cand_t    [   NUM_CAND-1:0]                 row_cand;
  tmc_col_cand_t                                      col_cur;
  tmc_row_cand_t                                      row_cur;
  tmc_col_cand_t                                      col_second;
  tmc_row_cand_t                                      row_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               rq_col_take;
  logic                                               wq_col_take;
  logic                                               bypass_take;
  logic                                               rq_row_wins;
  logic                                               rq_row_take;
  logic                                               wq_row_take;
  logic             [   NUM_CAND-1:0]                 avoid_valid;
  logic             [   NUM_CAND-1:0][    RANK_W-1:0] avoid_rank;
  logic             [   NUM_CAND-1:0][      BG_W-1:0] avoid_bg;

  tmc_col_done_t                                      col_done;
  logic             [   NUM_CAND-1:0]                 block_valid;
  logic             [   NUM_CAND-1:0]                 block_wq;
  logic             [   NUM_CAND-1:0][  RQ_IDX_W-1:0] block_idx;
  logic             [   NUM_CAND-1:0][  WQ_IDX_W-1:0] wq_block_idx;
  logic             [    NUM_CHK-1:0][BANK_IDX_W-1:0] chk_bank;
  logic             [    NUM_CHK-1:0]                 chk_busy;
  logic             [    NUM_CHK-1:0]                 rq_chk_self;
  logic             [    NUM_CHK-1:0]                 wq_chk_self;
  logic             [    NUM_CHK-1:0][  RQ_IDX_W-1:0] rq_chk_idx;
  logic             [    NUM_CHK-1:0][  WQ_IDX_W-1:0] wq_chk_idx;
  logic             [    NUM_CHK-1:0]                 rq_chk_hit;
  logic             [    NUM_CHK-1:0]                 wq_chk_hit;
  logic             [   NUM_CAND-1:0]                 rq_aged_hit;
  logic             [   NUM_CAND-1:0]                 wq_aged_hit;
  logic             [   NUM_CAND-1:0]                 rmw_stale;
  logic             [ BANK_IDX_W-1:0]                 idle_bank;

  logic             [   RQ_CNT_W-1:0]                 rq_count;
  logic             [   WQ_CNT_W-1:0]                 wq_count;
  logic                                               rq_aged;
  logic                                               wq_aged;
  logic                                               rq_soon;
  logic                                               wq_soon;

  // write batch state
  logic                                               write_mode_r;
  logic                                               full_end_r;
  logic                                               col_prev_r;
  logic                                               batch_full;
  logic                                               wr_stop;
  logic             [    BATCH_W-1:0]                 batch_count_r;
  logic             [    BATCH_W-1:0]                 read_count_r;
  logic                                               col_seen_r;
  logic                                               paced_r;
  logic                                               yielded_r;
  logic                                               batch_start;
  logic                                               batch_end;
  logic                                               start_by_rule;
  logic                                               end_by_rule;
  logic                                               own_idle;
  logic                                               give_way;
  logic             [    STALL_W-1:0]                 stall_r;
  logic                                               stall_switch;
  logic                                               col_issued;
  logic                                               wr_issued;
  logic                                               rd_issued;
  logic             [      AHEAD_W:0]                 ahead_rd_r;
  logic             [      AHEAD_W:0]                 ahead_wr_r;
  logic             [      AHEAD_W:0]                 cap_current;
  logic             [      AHEAD_W:0]                 cap_next;
  logic                                               rq_row_allow;
  logic                                               wq_row_allow;
  logic                                               discard_seen_r;

  // The write bytes go to the write buffer and are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               unused_inputs;
  assign unused_inputs = ^i_wr_ins_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_ins        = i_rd_ins_valid && o_rq_ready;

  // Ranks with a queued entry, and the ranks of this cycle's inserts, for the issue stage's
  // PDE check. Registered, this covers every entry queued in the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= o_rank_pending;
      for (int r = 0; r < MAX_RANKS; r++) begin
        if ((rd_ins && i_rd_ins.req.addr.rank == RANK_W'(r)) ||
            (scrub_rd_ins && i_scrub_rd.addr.rank == RANK_W'(r)) ||
            (i_wr_ins_valid && o_wr_ins_ready && i_wr_ins.addr.rank == RANK_W'(r)) ||
            (i_scrub_wr_valid && o_scrub_wr_ready && i_scrub_wr.addr.rank == RANK_W'(r))) begin
          pending_r[r] <= 1'b1;
        end
      end
    end
  end

  // Ages are kept as the cycle at which an entry passes the cap, so each entry compares its
  // stamp with one shared counter instead of counting down.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  assign age_due = now_r + i_cfg.age_cap;

  // Scrub requests carry no lookup, so their row hit comes from the live bank table.
  always_comb begin
    scrub_rd_req = i_scrub_rd;
    scrub_rd_req.wq_hit = 1'b0;
    scrub_rd_req.row_hit = o_bank_open[bank_index(i_scrub_rd.addr)] &&
      o_bank_row[bank_index(i_scrub_rd.addr)] == i_scrub_rd.addr.row;
    scrub_wr_req = i_scrub_wr;
    scrub_wr_req.wq_hit = 1'b0;
    scrub_wr_req.row_hit = o_bank_open[bank_index(i_scrub_wr.addr)] &&
      o_bank_row[bank_index(i_scrub_wr.addr)] == i_scrub_wr.addr.row;
  end

  // Read insert: a host read goes first. The host's ready keeps one entry back, so a scrub read
  // still finds room behind host reads that the throttle holds.
  assign o_rq_ready       = rq_ready;
  assign o_scrub_rd_ready = rq_free && !rd_ins;
  assign scrub_rd_ins     = i_scrub_rd_valid && o_scrub_rd_ready;
  assign rq_ins_valid     = rd_ins || scrub_rd_ins;

  always_comb begin
    if (rd_ins) begin
      rq_ins = i_rd_ins;
    end else begin
      rq_ins     = '0;
      rq_ins.req = scrub_rd_req;
    end
  end

  tmc_sched_rq u_rq (
    .clk                  (clk),
    .rst_n                (rst_n),
    .i_age_cap            (i_cfg.age_cap),
    .i_now                (now_r),
    .i_age_due            (age_due),
    .i_ins_valid          (rq_ins_valid),
    .i_ins                (rq_ins),
    .i_ins_scrub          (!rd_ins),
    .o_ready              (rq_ready),
    .o_free               (rq_free),
    .i_wq_pending         (wq_pending),
    .i_wq_line            (o_wq_line),
    .i_wins_valid         (wins_valid),
    .i_wins_idx           (wins_idx),
    .i_wins_line          (wins_line),
    .i_fwd_ok             (wq_fwd_ok),
    .o_late_tie           (late_tie),
    .i_event              (sched_event),
    .i_rd_soon            (rd_soon),
    .i_miss_ok            (miss_ok),
    .i_claimed            (claimed),
    .i_act_ok             (act_ok),
    .i_credit_ok          (credit_ok),
    .i_fence              (i_fence),
    .i_close_valid        (close_valid),
    .i_close_bank         (close_bank),
    .i_drain_valid        (drain_valid),
    .i_drain_rank         (drain_rank),
    .i_row_allow          (rq_row_allow),
    .i_rd_block           (i_gate.rd_block),
    .i_port_act_block     (i_gate.port_act_block),
    .i_avoid_valid        (avoid_valid),
    .i_avoid_rank         (avoid_rank),
    .i_avoid_bg           (avoid_bg),
    .o_bypass             (rq_bypass),
    .i_col_take           (rq_col_take),
    .i_row_take           (rq_row_take),
    .i_bypass_take        (bypass_take),
    .o_alloc_oh           (rq_alloc_oh),
    .o_col_base           (rq_col_base),
    .o_row_base           (rq_row_base),
    .o_aged               (rq_aged_entries),
    .o_qos_high           (rq_qos_high),
    .o_same_bg            (rq_same_bg),
    .o_row_same_bg        (rq_row_same_bg),
    .o_tied               (rq_tied),
    .o_scrub              (rq_scrub),
    .o_addr               (rq_addr),
    .o_port               (rq_port),
    .o_slot               (rq_slot),
    .o_tie                (rq_tie),
    .i_pick               (rq_pick),
    .i_col_done           (col_done),
    .i_block_valid        (block_valid & ~block_wq),
    .i_block_idx          (block_idx),
    .i_chk_bank           (chk_bank),
    .i_chk_busy           (chk_busy),
    .i_chk_self           (rq_chk_self),
    .i_chk_idx            (rq_chk_idx),
    .o_chk_hit            (rq_chk_hit),
    .o_chk_aged_hit       (rq_aged_hit[0]),
    .o_chk_aged_hit_second(rq_aged_hit[1]),
    .o_count              (rq_count),
    .o_aged_any           (rq_aged),
    .o_soon_any           (rq_soon),
    .o_rank_busy          (rq_rank_busy),
    .o_err_valid          (o_err_valid),
    .o_err_slot           (o_err_slot),
    .i_err_ready          (i_err_ready)
  );

  tmc_sched_rq_pick u_rq_pick (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_alloc_valid (rq_ins_valid),
    .i_alloc_onehot(rq_alloc_oh),
    .i_col_base    (rq_col_base),
    .i_row_base    (rq_row_base),
    .i_aged        (rq_aged_entries),
    .i_qos_high    (rq_qos_high),
    .i_same_bg     (rq_same_bg),
    .i_row_same_bg (rq_row_same_bg),
    .i_tied        (rq_tied),
    .i_scrub       (rq_scrub),
    .i_addr        (rq_addr),
    .i_port        (rq_port),
    .i_slot        (rq_slot),
    .i_tie         (rq_tie),
    .o_col         (rq_col),
    .o_row         (rq_row),
    .o_pick        (rq_pick)
  );

  tmc_sched_wq u_wq (
    .clk                  (clk),
    .rst_n                (rst_n),
    .i_age_cap            (i_cfg.age_cap),
    .i_now                (now_r),
    .i_age_due            (age_due),
    .i_ins_valid          (i_wr_ins_valid),
    .i_ins                (i_wr_ins),
    .i_scrub_valid        (i_scrub_wr_valid),
    .i_scrub              (scrub_wr_req),
    .o_ready              (o_wr_ins_ready),
    .o_scrub_ready        (o_scrub_wr_ready),
    .o_scrub_drop         (o_scrub_wr_drop),
    .o_wbuf_ins_valid     (o_wbuf_ins_valid),
    .o_wbuf_ins_idx       (o_wbuf_ins_idx),
    .o_wbuf_ins_merge     (o_wbuf_ins_merge),
    .o_wbuf_ins_scrub     (o_wbuf_ins_scrub),
    .o_wins_valid         (wins_valid),
    .o_wins_idx           (wins_idx),
    .o_wins_line          (wins_line),
    .o_discard            (wq_discard),
    .o_line               (o_wq_line),
    .o_pending            (wq_pending),
    .o_fwd_ok             (wq_fwd_ok),
    .i_full               (i_wbuf_full),
    .i_wbuf_ins_hold      (i_wbuf_ins_hold),
    .i_fill_valid         (i_fill_valid),
    .i_fill_idx           (i_fill_idx),
    .i_fill_ue            (i_fill_ue),
    .i_event              (sched_event),
    .i_rd_soon            (rd_soon),
    .i_wr_soon            (wr_soon),
    .i_miss_ok            (miss_ok),
    .i_claimed            (claimed),
    .i_act_ok             (act_ok),
    .i_fence              (i_fence),
    .i_close_valid        (close_valid),
    .i_close_bank         (close_bank),
    .i_drain_valid        (drain_valid),
    .i_drain_rank         (drain_rank),
    .i_row_allow          (wq_row_allow),
    .i_rd_block           (i_gate.rd_block),
    .i_wr_block           (i_gate.wr_block),
    .i_port_act_block     (i_gate.port_act_block),
    .i_write_mode         (write_mode_r),
    .i_avoid_valid        (avoid_valid),
    .i_avoid_rank         (avoid_rank),
    .i_avoid_bg           (avoid_bg),
    .o_col                (wq_col),
    .o_row                (wq_row),
    .i_col_take           (wq_col_take),
    .i_row_take           (wq_row_take),
    .i_col_done           (col_done),
    .i_block_valid        (block_valid & block_wq),
    .i_block_idx          (wq_block_idx),
    .i_chk_bank           (chk_bank),
    .i_chk_busy           (chk_busy),
    .i_chk_self           (wq_chk_self),
    .i_chk_idx            (wq_chk_idx),
    .o_chk_hit            (wq_chk_hit),
    .o_chk_aged_hit       (wq_aged_hit[0]),
    .o_chk_aged_hit_second(wq_aged_hit[1]),
    .o_rmw_stale          (rmw_stale),
    .o_count              (wq_count),
    .o_aged_any           (wq_aged),
    .o_soon_any           (wq_soon),
    .o_rank_busy          (wq_rank_busy),
    .o_empty              (wq_empty)
  );

  assign o_wq_pending = wq_pending;

  // Stage 2: the batch queue owns the column slot; RMW reads and the bypass fill in. Both
  // candidates of a slot come from one queue. The bank of each source is decoded before the
  // take, so the decode is not behind the pick.
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      rq_col_oh[k] = NUM_BANKS'(1) << bank_index(rq_col[k].addr);
      wq_col_oh[k] = NUM_BANKS'(1) << bank_index(wq_col[k].addr);
      rq_row_oh[k] = NUM_BANKS'(1) << bank_index(rq_row[k].addr);
      wq_row_oh[k] = NUM_BANKS'(1) << bank_index(wq_row[k].addr);
    end
  end

  assign bypass_oh = NUM_BANKS'(1) << bank_index(rq_bypass.addr);

  always_comb begin
    rq_col_take = 1'b0;
    wq_col_take = 1'b0;
    bypass_take = 1'b0;
    col_nxt     = '0;
    col_oh_nxt  = '0;
    if (write_mode_r) begin
      wq_col_take = wq_col[0].valid;
      col_nxt     = wq_col;
      for (int k = 0; k < NUM_CAND; k++) begin
        col_oh_nxt[k] = wq_col[k].valid ? wq_col_oh[k] : '0;
      end
    end else if (rq_col[0].valid) begin
      rq_col_take = 1'b1;
      col_nxt     = rq_col;
      for (int k = 0; k < NUM_CAND; k++) begin
        col_oh_nxt[k] = rq_col[k].valid ? rq_col_oh[k] : '0;
      end
    end else if (wq_col[0].valid) begin
      wq_col_take = 1'b1;
      col_nxt     = wq_col;
      for (int k = 0; k < NUM_CAND; k++) begin
        col_oh_nxt[k] = wq_col[k].valid ? wq_col_oh[k] : '0;
      end
    end else if (rq_bypass.valid) begin
      bypass_take   = 1'b1;
      col_nxt[0]    = rq_bypass;
      col_oh_nxt[0] = bypass_oh;
    end
  end

  // A bypassed read whose line a write of the same cycle took is dropped in stage 3 and comes
  // back as a forward once the read queue has tied it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_cur_r <= 1'b0;
    end else begin
      bypass_cur_r <= bypass_take;
    end
  end

  // stage 2: the row slot goes to the higher class of the first candidates, on a tie to the
  // batch queue
  assign rq_row_wins = rq_row[0].prio > wq_row[0].prio ||
    (rq_row[0].prio == wq_row[0].prio && !write_mode_r);

  always_comb begin
    rq_row_take = 1'b0;
    wq_row_take = 1'b0;
    if (rq_row_wins) begin
      rq_row_take = rq_row[0].valid;
      row_nxt     = rq_row;
      for (int k = 0; k < NUM_CAND; k++) begin
        row_oh_nxt[k] = rq_row[k].valid ? rq_row_oh[k] : '0;
      end
    end else begin
      wq_row_take = wq_row[0].valid;
      row_nxt     = wq_row;
      for (int k = 0; k < NUM_CAND; k++) begin
        row_oh_nxt[k] = wq_row[k].valid ? wq_row_oh[k] : '0;
      end
    end
  end

  tmc_sched_issue u_issue (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_cfg          (i_cfg),
    .i_tim          (i_tim),
    .i_now          (now_r),
    .i_col          (col_nxt),
    .i_col_oh       (col_oh_nxt),
    .i_col_drop     (bypass_cur_r && late_tie),
    .i_row          (row_nxt),
    .i_row_oh       (row_oh_nxt),
    .o_col          (col_cand),
    .o_row          (row_cand),
    .i_act_mask     (i_act_mask),
    .i_rd_mask      (i_rd_mask),
    .i_wr_mask      (i_wr_mask),
    .i_pre_mask     (i_pre_mask),
    .i_rank_mask    (i_rank_mask),
    .i_faw_next_mask(i_faw_next_mask),
    .i_faw_next_soon(i_faw_next_soon),
    .i_delay_next   (i_delay_next),
    .i_act_soon     (i_act_soon),
    .i_rd_soon      (i_rd_soon),
    .i_wr_soon      (i_wr_soon),
    .i_pre_soon     (i_pre_soon),
    .o_miss_ok      (miss_ok),
    .o_claimed      (claimed),
    .o_rd_soon      (rd_soon),
    .o_wr_soon      (wr_soon),
    .i_rq_chk_hit   (rq_chk_hit),
    .i_wq_chk_hit   (wq_chk_hit),
    .i_aged_hit     (rq_aged_hit | wq_aged_hit),
    .i_rmw_stale    (rmw_stale),
    .i_wq_pending   (wq_pending),
    .i_fence        (i_fence),
    .i_wr_stop      (wr_stop),
    .i_fwd_credit   (i_fwd_credit),
    .o_credit_ok    (credit_ok),
    .o_credits_home (credits_home),
    .i_maint        (i_maint),
    .o_maint_ack    (o_maint_ack),
    .i_rank_pending (pending_r),
    .i_alert        (i_alert),
    .i_obligation   (i_obligation),
    .i_gate         (i_gate),
    .o_act_port     (o_act_port),
    .o_act_scrub    (o_act_scrub),
    .o_drain_valid  (drain_valid),
    .o_drain_rank   (drain_rank),
    .o_issue        (o_issue),
    .i_wbuf_rd_hold (i_wbuf_rd_hold),
    .o_wbuf_rd_valid(o_wbuf_rd_valid),
    .o_wbuf_rd_idx  (o_wbuf_rd_idx),
    .o_wbuf_rd_fwd  (o_wbuf_rd_fwd),
    .o_wbuf_rd_slot (o_wbuf_rd_slot),
    .o_col_done     (col_done),
    .o_block_valid  (block_valid),
    .o_block_wq     (block_wq),
    .o_block_idx    (block_idx),
    .o_event        (sched_event),
    .o_close_valid  (close_valid),
    .o_close_bank   (close_bank),
    .o_idle_bank    (idle_bank),
    .o_ahead_rd     (ahead_rd),
    .o_ahead_wr     (ahead_wr),
    .o_bank_open    (o_bank_open),
    .o_bank_row     (o_bank_row)
  );

  // stage 3 checks run against the registered candidates
  assign col_cur    = col_cand[0];
  assign row_cur    = row_cand[0];
  assign col_second = col_cand[1];
  assign row_second = row_cand[1];

  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      avoid_valid[k]  = col_cand[k].valid && col_cand[k].kind != COL_FWD;
      avoid_rank[k]   = col_cand[k].addr.rank;
      avoid_bg[k]     = col_cand[k].addr.bg;
      wq_block_idx[k] = block_idx[k][WQ_IDX_W-1:0];
    end
  end

  assign chk_bank[CHK_COL] = bank_index(col_cur.addr);
  assign chk_bank[CHK_ROW] = bank_index(row_cur.addr);
  assign chk_bank[CHK_IDLE] = idle_bank;
  assign chk_bank[CHK_COL2] = bank_index(col_second.addr);
  assign chk_bank[CHK_ROW2] = bank_index(row_second.addr);
  assign chk_busy = {row_second.valid, avoid_valid[1], 1'b0, row_cur.valid, avoid_valid[0]};
  assign rq_chk_self = {
    row_second.valid && !row_second.wq,
    col_second.valid && !col_second.wq,
    1'b0,
    row_cur.valid && !row_cur.wq,
    col_cur.valid && !col_cur.wq
  };
  assign wq_chk_self = {
    row_second.valid && row_second.wq,
    col_second.valid && col_second.wq,
    1'b0,
    row_cur.valid && row_cur.wq,
    col_cur.valid && col_cur.wq
  };
  assign rq_chk_idx = {row_second.idx, col_second.idx, RQ_IDX_W'(0), row_cur.idx, col_cur.idx};
  assign wq_chk_idx = {
    row_second.idx[WQ_IDX_W-1:0],
    col_second.idx[WQ_IDX_W-1:0],
    WQ_IDX_W'(0),
    row_cur.idx[WQ_IDX_W-1:0],
    col_cur.idx[WQ_IDX_W-1:0]
  };

  // an ACT to a closed bank could issue soon
  assign act_ok = miss_ok & ~o_bank_open;

  // Write batching. A forward is neither a column command nor an issued read here, because it
  // puts nothing on the slots.
  assign col_issued = col_done.valid && col_done.wq == write_mode_r && col_done.kind != COL_FWD;
  assign wr_issued = col_done.valid && col_done.wq && col_done.kind == COL_WR;
  assign rd_issued = col_done.valid && !col_done.wq && col_done.kind != COL_FWD;

  // A batch gives way once none of its entries is ready soon while an entry of the other queue
  // is, after a column command of its own. A write batch that gave way comes back as soon as
  // the roles swap, without waiting for a read. The queue ORs come from registers.
  //
  // The bits were formed in the previous cycle, before that cycle's column command, so they do
  // not show the tWTR or tRTW that it starts for the other queue. A batch therefore does not
  // give way in the cycle after a column command of its own.
  assign own_idle = write_mode_r ? !wq_soon && rq_soon && !wq_aged :
    !rq_soon && wq_soon && !rq_aged;
  assign give_way = own_idle && ((col_seen_r && !col_prev_r) || (!write_mode_r && yielded_r));

  // A batch that has issued no column yet, such as writes of a port whose ACT budget is spent,
  // gives way after STALL_LIMIT cycles in which only the other queue had entries ready soon.
  assign stall_switch = own_idle && stall_r == STALL_W'(STALL_LIMIT);

  assign start_by_rule = rq_count == '0 || wq_aged ||
    (wq_count >= i_cfg.wq_hwm && read_count_r >= i_cfg.max_batch);
  assign batch_full = rq_count != '0 &&
    ((wq_count <= i_cfg.wq_lwm && !paced_r) || batch_count_r >= i_cfg.max_batch);
  assign end_by_rule = wq_count == '0 || (rq_count != '0 && rq_aged) || batch_full;
  assign batch_start = !write_mode_r && wq_count != '0 &&
    (start_by_rule || give_way || stall_switch);
  assign batch_end = write_mode_r && (end_by_rule || give_way || stall_switch);

  // Stage 3 still holds the candidates picked in the previous cycle, and the counts cover every
  // column command up to the previous cycle. A WR there issues only while the batch has room by
  // BATCH.max and the low watermark, and none does in the cycle after a batch ended by them. A
  // write past the age cap starts a batch at once after such an end, so while one is queued
  // the limits give way to it, or the two batch states could alternate with no WR ever issued.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_end_r <= 1'b0;
    end else begin
      full_end_r <= batch_end && batch_full;
    end
  end

  // own column command of the previous cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_prev_r <= 1'b0;
    end else begin
      col_prev_r <= col_issued;
    end
  end

  assign wr_stop = !wq_aged && (write_mode_r ? batch_full : full_end_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_r <= '0;
    end else if (!own_idle || col_seen_r || batch_start || batch_end) begin
      stall_r <= '0;
    end else if (!stall_switch) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  // A write batch started by readiness alone is paced: the low watermark does not end it,
  // because the high one did not start it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_mode_r  <= 1'b0;
      batch_count_r <= '0;
      read_count_r  <= '1;
      col_seen_r    <= 1'b0;
      paced_r       <= 1'b0;
      yielded_r     <= 1'b0;
    end else begin
      if (batch_start) begin
        write_mode_r  <= 1'b1;
        batch_count_r <= '0;
        col_seen_r    <= 1'b0;
        paced_r       <= !start_by_rule;
        yielded_r     <= 1'b0;
      end else if (batch_end) begin
        write_mode_r <= 1'b0;
        read_count_r <= '0;
        col_seen_r   <= 1'b0;
        paced_r      <= 1'b0;
        yielded_r    <= !end_by_rule;
      end else begin
        if (col_issued) begin
          col_seen_r <= 1'b1;
        end
        if (wr_issued && batch_count_r != '1) begin
          batch_count_r <= batch_count_r + 1'b1;
        end
        if (rd_issued && read_count_r != '1) begin
          read_count_r <= read_count_r + 1'b1;
        end
      end
    end
  end

  // Rows opened ahead of their column commands, counted per queue from the claims of the issue
  // stage and registered. A queue opens no row while its count is at the cap of its role, the
  // current batch or the next one. Entries past the age cap are exempt in stage 1.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_rd_r <= '0;
      ahead_wr_r <= '0;
    end else begin
      ahead_rd_r <= (AHEAD_W + 1)'(count_banks(ahead_rd));
      ahead_wr_r <= (AHEAD_W + 1)'(count_banks(ahead_wr));
    end
  end

  // a current cap of zero is read as one, or the batch could open no row at all
  assign cap_current = i_cfg.ahead_current == '0 ? (AHEAD_W + 1)'(1) :
    (AHEAD_W + 1)'(i_cfg.ahead_current);
  assign cap_next = (AHEAD_W + 1)'(i_cfg.ahead_next);
  assign rq_row_allow = ahead_rd_r < (write_mode_r ? cap_next : cap_current);
  assign wq_row_allow = ahead_wr_r < (write_mode_r ? cap_current : cap_next);

  // fence: one discard pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_seen_r <= 1'b0;
    end else if (wq_discard) begin
      discard_seen_r <= 1'b1;
    end
  end

  assign o_wq_discard   = wq_discard && !discard_seen_r;

  // status for the maintenance and power units
  assign o_rank_pending = rq_rank_busy | wq_rank_busy;
  assign o_idle         = rq_count == '0 && wq_empty && credits_home && !o_err_valid;

`ifndef SYNTHESIS
  a_fill_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) i_fill_valid && i_fill_fenced |-> i_fence)
  else $error("fenced fill before the fence");

  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
    o_err_slot
  ))
  else $error("error completion dropped before it was taken");

  a_fwd_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_wbuf_rd_valid |-> wq_pending[o_wbuf_rd_idx] && i_wbuf_full[o_wbuf_rd_idx])
  else $error("write buffer read of a freed or incomplete entry");

  a_stall_range :
  assert property (@(posedge clk) disable iff (!rst_n) stall_r <= STALL_W'(STALL_LIMIT))
  else $error("stall count past its limit");

  a_ahead_claims :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ahead_rd & ahead_wr) == '0 && ((ahead_rd | ahead_wr) & ~o_bank_open) == '0)
  else $error("a bank opened ahead for both queues, or a closed bank counted as opened ahead");

  a_one_column :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {rq_col_take, wq_col_take, bypass_take}
  ) && !(rq_row_take && wq_row_take))
  else $error("two candidates for one slot");

  // the two candidates of a slot never share an entry or a bank group
  a_two_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!col_second.valid || (col_cur.valid && col_cur.wq == col_second.wq &&
      col_cur.idx != col_second.idx &&
      col_cur.addr.bg[HALF_BIT] != col_second.addr.bg[HALF_BIT])) &&
    (!row_second.valid || (row_cur.valid && row_cur.wq == row_second.wq &&
      row_cur.idx != row_second.idx &&
      row_cur.addr.bg[HALF_BIT] != row_second.addr.bg[HALF_BIT])))
  else $error("the second candidate shares the first one's entry or half");

`endif

endmodule
