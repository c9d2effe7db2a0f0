// Write queue of the scheduler: 32 entries, merge and RMW state, stage 1 and stage 2
//
// An entry owns the write-buffer line of the same index and stays the only unissued
// entry of its line: later writes merge into it by byte mask until stage 2 picks it. A
// partial entry first issues an RMW read and waits for its fill. After its WR issues, the
// entry is held one more cycle so the write buffer read has taken the line before reuse.
module tmc_sched_wq
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
(
  input  logic                                                clk,
  input  logic                                                rst_n,
  input  logic             [      AGE_W-1:0]                  i_age_cap,
  input  logic             [      AGE_W-1:0]                  i_now,
  input  logic             [      AGE_W-1:0]                  i_age_due,
  // insert, offered; the host write goes first
  input  logic                                                i_ins_valid,
  input  tmc_req_t                                            i_ins,
  input  logic                                                i_scrub_valid,
  // a scrub write has no lookup fields
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_req_t                                            i_scrub,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                                o_ready,
  output logic                                                o_scrub_ready,
  output logic                                                o_scrub_drop,
  output logic                                                o_wbuf_ins_valid,
  output logic             [   WQ_IDX_W-1:0]                  o_wbuf_ins_idx,
  output logic                                                o_wbuf_ins_merge,
  output logic                                                o_wbuf_ins_scrub,
  output logic                                                o_wins_valid,
  output logic             [   WQ_IDX_W-1:0]                  o_wins_idx,
  output logic             [LINE_ADDR_W-1:0]                  o_wins_line,
  output logic                                                o_discard,
  // lookup state for the ports and the read queue
  output logic             [   WQ_DEPTH-1:0][LINE_ADDR_W-1:0] o_line,
  output logic             [   WQ_DEPTH-1:0]                  o_pending,
  output logic             [   WQ_DEPTH-1:0]                  o_fwd_ok,
  // write buffer state and fill
  input  logic             [   WQ_DEPTH-1:0]                  i_full,
  input  logic                                                i_wbuf_ins_hold,
  input  logic                                                i_fill_valid,
  input  logic             [   WQ_IDX_W-1:0]                  i_fill_idx,
  input  logic                                                i_fill_ue,
  // stage 1 inputs
  input  tmc_sched_event_t [  NUM_SLOTS-1:0]                  i_event,
  input  logic             [  NUM_BANKS-1:0]                  i_rd_soon,
  input  logic             [  NUM_BANKS-1:0]                  i_wr_soon,
  input  logic             [  NUM_BANKS-1:0]                  i_miss_ok,
  input  logic             [  NUM_BANKS-1:0]                  i_claimed,
  input  logic             [  NUM_BANKS-1:0]                  i_act_ok,
  input  logic                                                i_fence,
  input  logic                                                i_close_valid,
  input  logic             [ BANK_IDX_W-1:0]                  i_close_bank,
  input  logic                                                i_drain_valid,
  input  logic             [     RANK_W-1:0]                  i_drain_rank,
  input  logic                                                i_row_allow,
  input  logic             [  MAX_RANKS-1:0]                  i_rd_block,
  input  logic             [  MAX_RANKS-1:0]                  i_wr_block,
  input  logic             [  NUM_PORTS-1:0]                  i_port_act_block,
  // stage 2
  input  logic                                                i_write_mode,
  input  logic             [   NUM_CAND-1:0]                  i_avoid_valid,
  input  logic             [   NUM_CAND-1:0][     RANK_W-1:0] i_avoid_rank,
  input  logic             [   NUM_CAND-1:0][       BG_W-1:0] i_avoid_bg,
  output tmc_col_cand_t    [   NUM_CAND-1:0]                  o_col,
  output tmc_row_cand_t    [   NUM_CAND-1:0]                  o_row,
  input  logic                                                i_col_take,
  input  logic                                                i_row_take,
  // stage 3 results
  input  tmc_col_done_t                                       i_col_done,
  input  logic             [   NUM_CAND-1:0]                  i_block_valid,
  input  logic             [   NUM_CAND-1:0][   WQ_IDX_W-1:0] i_block_idx,
  input  logic             [    NUM_CHK-1:0][ BANK_IDX_W-1:0] i_chk_bank,
  input  logic             [    NUM_CHK-1:0]                  i_chk_busy,
  input  logic             [    NUM_CHK-1:0]                  i_chk_self,
  input  logic             [    NUM_CHK-1:0][   WQ_IDX_W-1:0] i_chk_idx,
  output logic             [    NUM_CHK-1:0]                  o_chk_hit,
  output logic                                                o_chk_aged_hit,
  output logic                                                o_chk_aged_hit_second,
  output logic             [   NUM_CAND-1:0]                  o_rmw_stale,
  // status
  output logic             [   WQ_CNT_W-1:0]                  o_count,
  output logic                                                o_aged_any,
  output logic                                                o_soon_any,
  output logic             [  MAX_RANKS-1:0]                  o_rank_busy,
  output logic                                                o_empty
);

  // entry state; the wide fields are unpacked so that each entry is a word of its own
  logic              [   WQ_DEPTH-1:0]               valid_r;
  logic              [   WQ_DEPTH-1:0]               pending_r;
  logic              [   WQ_DEPTH-1:0]               issued_r;
  logic              [   WQ_DEPTH-1:0]               fill_wait_r;
  logic              [   WQ_DEPTH-1:0]               poison_r;
  logic              [LINE_ADDR_W-1:0]               line_r            [WQ_DEPTH];
  tmc_daddr_t                                        addr_r            [WQ_DEPTH];
  logic              [   WQ_DEPTH-1:0]               qos_high_r;
  logic              [     PORT_W-1:0]               port_r            [WQ_DEPTH];
  logic              [   WQ_DEPTH-1:0]               scrub_r;
  logic              [   WQ_DEPTH-1:0]               hit_r;
  logic              [   WQ_DEPTH-1:0]               blocked_r;
  logic              [      AGE_W-1:0]               due_r             [WQ_DEPTH];
  logic              [   WQ_DEPTH-1:0]               aged_r;
  logic              [   WQ_DEPTH-1:0]               inflight_r;
  logic              [   WQ_DEPTH-1:0]               col_rdy_r;
  logic              [   WQ_DEPTH-1:0]               row_rdy_r;
  logic              [   WQ_DEPTH-1:0]               soon_r;
  logic              [   WQ_DEPTH-1:0]               full_kind_r;
  logic              [   WQ_CNT_W-1:0]               count_r;
  logic                                              ready_r;
  logic                                              free_r;

  logic                                              wins_prev_valid_r;
  logic              [   WQ_IDX_W-1:0]               wins_prev_idx_r;
  logic              [LINE_ADDR_W-1:0]               wins_prev_line_r;

  // scrub write-back, matched against the entries one cycle ahead
  logic              [   WQ_DEPTH-1:0]               scrub_seen_r;
  logic                                              scrub_checked_r;
  logic                                              scrub_turn;
  logic              [LINE_ADDR_W-1:0]               scrub_line_r;

  logic              [   WQ_DEPTH-1:0]               pend;
  logic              [   WQ_DEPTH-1:0]               mergeable;
  logic              [   WQ_DEPTH-1:0]               alloc_oh;
  logic              [   WQ_IDX_W-1:0]               alloc_idx;
  logic              [   WQ_DEPTH-1:0]               spare_oh;
  logic              [   WQ_DEPTH-1:0]               alloc;
  logic                                              lookup_ok;
  logic                                              lookup_closed;
  logic                                              wr_prev_r;
  logic              [   WQ_IDX_W-1:0]               wr_prev_idx_r;
  logic                                              prev_match;
  logic                                              merge_hit;
  logic              [   WQ_IDX_W-1:0]               merge_idx;
  logic                                              merge_open;
  logic              [   WQ_DEPTH-1:0]               merge_oh;
  logic                                              do_merge;
  logic                                              do_alloc;
  logic                                              host_alloc;
  logic              [   WQ_DEPTH-1:0]               scrub_cmp;
  logic                                              scrub_match;
  logic                                              scrub_alloc;
  // the lookup fields are not needed once the insert is decided
  /* verilator lint_off UNUSEDSIGNAL */
  tmc_req_t                                          alloc_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              ins_hit;
  tmc_event_decode_t                                 ev;

  logic                                              wr_issued;
  logic              [   WQ_DEPTH-1:0]               wr_done;
  logic              [   WQ_DEPTH-1:0]               rmw_done;
  logic              [   WQ_DEPTH-1:0]               fill_done;
  logic              [   WQ_DEPTH-1:0]               discard;
  logic              [   WQ_DEPTH-1:0]               col_rdy_nxt;
  logic              [   WQ_DEPTH-1:0]               row_rdy_nxt;
  logic              [   WQ_DEPTH-1:0]               soon_nxt;
  logic              [   WQ_DEPTH-1:0]               hit_nxt;
  logic              [   WQ_DEPTH-1:0]               unblock;
  logic              [   WQ_DEPTH-1:0]               age_hit;

  logic              [   WQ_DEPTH-1:0]               col_base;
  logic              [   WQ_DEPTH-1:0]               row_base;
  logic              [   WQ_DEPTH-1:0]               same_bg;
  logic              [   WQ_DEPTH-1:0]               row_same_bg;
  logic              [   WQ_DEPTH-1:0]               row_bank_busy;
  logic              [   WQ_DEPTH-1:0]               col_bank_busy;
  logic              [    NUM_CHK-1:0][WQ_DEPTH-1:0] chk_match;
  logic              [    NUM_CHK-1:0][WQ_DEPTH-1:0] chk_self_oh;
  logic              [   WQ_DEPTH-1:0]               hit_waiting;
  logic              [   WQ_DEPTH-1:0]               merged_r;
  logic              [   WQ_DEPTH-1:0]               upper;
  logic              [            5:0][WQ_DEPTH-1:0] pick_req;
  logic              [            5:0][WQ_DEPTH-1:0] pick_oh;
  logic              [            1:0][WQ_DEPTH-1:0] pick_any;
  tmc_class_e        [            1:0]               row_prio;
  tmc_col_cand_t     [            1:0]               col_half;
  tmc_row_cand_t     [            1:0]               row_half;
  logic                                              col_upper_first;
  logic                                              row_upper_first;

  // allocation
  always_comb begin
    alloc_oh  = '0;
    alloc_idx = '0;
    for (int e = WQ_DEPTH - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        alloc_oh    = '0;
        alloc_oh[e] = 1'b1;
        alloc_idx   = WQ_IDX_W'(e);
      end
    end
  end

  // second free entry, for the host's ready
  always_comb begin
    spare_oh = '0;
    for (int e = WQ_DEPTH - 1; e >= 0; e--) begin
      if (!valid_r[e] && !alloc_oh[e]) begin
        spare_oh    = '0;
        spare_oh[e] = 1'b1;
      end
    end
  end

  // Insert checks. The port looked the line up in the previous cycle's table, and an entry is
  // never reused while it stays valid, so a hit still holds unless that entry's WR issued in
  // the previous cycle. The entry is closed while it is one of the two stage 3 candidates.
  // Both are compares with registered indices rather than selects by the offered index. A miss
  // is checked against the write of the previous cycle, which the lookup could not see.
  assign pend = valid_r & pending_r;
  assign mergeable = pend & ~inflight_r;
  assign lookup_ok = i_ins.wq_hit && !(wr_prev_r && wr_prev_idx_r == i_ins.wq_idx);
  assign lookup_closed =
    (i_chk_self[CHK_COL] && i_chk_idx[CHK_COL] == i_ins.wq_idx) ||
    (i_chk_self[CHK_ROW] && i_chk_idx[CHK_ROW] == i_ins.wq_idx) ||
    (i_chk_self[CHK_COL2] && i_chk_idx[CHK_COL2] == i_ins.wq_idx) ||
    (i_chk_self[CHK_ROW2] && i_chk_idx[CHK_ROW2] == i_ins.wq_idx);
  assign prev_match = wins_prev_valid_r && wins_prev_line_r == i_ins.line;
  assign merge_hit = lookup_ok || prev_match;
  assign merge_idx = lookup_ok ? i_ins.wq_idx : wins_prev_idx_r;
  assign merge_open = lookup_ok ? !lookup_closed : mergeable[wins_prev_idx_r];

  // An entry picked by stage 2 is closed until stage 3 decides, so the write waits.
  // A synchronous reset lands at the end of the cycle, so ready is gated with it directly.
  // The write buffer's hold stops every insert that would use it. A new host entry needs two
  // free entries, as the last one is kept for the scrub write-back, and the host gives way in
  // the scrub write-back's turn.
  assign o_ready = rst_n && !scrub_turn &&
    (i_fence || (!i_wbuf_ins_hold && (merge_hit ? merge_open : ready_r)));

  assign do_merge = i_ins_valid && !i_fence && !i_wbuf_ins_hold && !scrub_turn && merge_hit &&
    merge_open;
  assign host_alloc = i_ins_valid && !i_fence && !i_wbuf_ins_hold && !scrub_turn && !merge_hit &&
    ready_r;

  // Scrub write-back: never merged, and dropped when any entry (issued or not) still holds the
  // line, because that write is newer than the scrub read. The 32 line compares are
  // registered, so a write-back is answered in the cycle after it is first offered. An entry
  // allocated in between shows up in the previous write.
  //
  // That cycle is the write-back's turn while an entry is free, and the host write waits in it.
  // The turn comes from registers only, so the host's ready does not wait for the scrubber, and
  // the write-back does not wait for the host's merge lookup on its way to the write buffer.
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_scrub
    assign scrub_cmp[e] = line_r[e] == i_scrub.line;
  end

  assign scrub_match = |(scrub_seen_r & valid_r) ||
    (wins_prev_valid_r && wins_prev_line_r == i_scrub.line);
  assign scrub_turn = scrub_checked_r && free_r;
  assign o_scrub_ready = rst_n && scrub_turn && scrub_line_r == i_scrub.line &&
    (i_fence || scrub_match || !i_wbuf_ins_hold);
  assign o_scrub_drop = i_scrub_valid && o_scrub_ready && (i_fence || scrub_match);
  assign scrub_alloc = i_scrub_valid && o_scrub_ready && !o_scrub_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_checked_r <= 1'b0;
    end else begin
      scrub_checked_r <= i_scrub_valid && !o_scrub_ready;
    end
  end

  always_ff @(posedge clk) begin
    scrub_seen_r <= scrub_cmp & ~alloc;
    scrub_line_r <= i_scrub.line;
  end

  assign do_alloc         = host_alloc || scrub_alloc;
  assign alloc            = do_alloc ? alloc_oh : '0;
  assign alloc_req        = scrub_alloc ? i_scrub : i_ins;
  assign merge_oh         = do_merge ? WQ_DEPTH'(1) << merge_idx : '0;

  assign o_wbuf_ins_valid = do_merge || do_alloc;
  assign o_wbuf_ins_idx   = i_ins_valid && merge_hit && !scrub_turn ? merge_idx : alloc_idx;
  assign o_wbuf_ins_merge = do_merge;
  assign o_wbuf_ins_scrub = scrub_alloc;
  assign o_wins_valid     = do_merge || do_alloc;
  assign o_wins_idx       = o_wbuf_ins_idx;
  assign o_wins_line      = alloc_req.line;

  // broadcast commands, decoded once for all entries
  assign ev               = event_decode(i_event);
  assign ins_hit          = event_next_hit(ev, alloc_req.addr, alloc_req.row_hit);

  // stage 3 results
  assign wr_issued        = i_col_done.valid && i_col_done.wq && i_col_done.kind == COL_WR;

  always_comb begin
    wr_done   = '0;
    rmw_done  = '0;
    fill_done = '0;
    if (i_col_done.valid && i_col_done.wq) begin
      if (i_col_done.kind == COL_WR) begin
        wr_done[i_col_done.idx[WQ_IDX_W-1:0]] = 1'b1;
      end else begin
        rmw_done[i_col_done.idx[WQ_IDX_W-1:0]] = 1'b1;
      end
    end
    if (i_fill_valid) begin
      fill_done[i_fill_idx] = 1'b1;
    end
  end

  assign discard   = i_fence ? (valid_r & pending_r) : '0;
  assign o_discard = |discard || (i_ins_valid && i_fence && rst_n);

  // Per entry: row-hit and block tracking, the age stamp, the bank compares against the
  // stage 3 candidates and the stage 1 readiness.
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_entry
    logic [BANK_IDX_W-1:0] bank;
    logic [   NUM_CHK-1:0] bank_match;
    logic                  col_blocked;
    logic                  col_soon;
    logic                  live;
    logic                  open;
    logic                  port_blocked;

    assign bank       = bank_index(addr_r[e]);
    assign hit_nxt[e] = event_next_hit(ev, addr_r[e], hit_r[e]);
    assign unblock[e] = event_next_unblock(ev, addr_r[e]);
    assign age_hit[e] = i_now == due_r[e];

    // Banks that the stage 3 candidates may open or close in this cycle. Their entries are kept
    // from the row pick, because the bank state that stage 1 and stage 2 see does not show it
    // yet. An aged entry is not kept back by the column candidate's bank, or a stream of hits
    // to the open row would hide it from the row pick for good.
    tmc_sched_entry_avoid u_avoid (
      .i_addr         (addr_r[e]),
      .i_avoid_valid  (i_avoid_valid),
      .i_avoid_rank   (i_avoid_rank),
      .i_avoid_bg     (i_avoid_bg),
      .i_chk_bank     (i_chk_bank),
      .i_chk_busy     (i_chk_busy),
      .o_chk_match    (bank_match),
      .o_row_bank_busy(row_bank_busy[e]),
      .o_col_bank_busy(col_bank_busy[e]),
      .o_same_bg      (same_bg[e]),
      .o_row_same_bg  (row_same_bg[e])
    );

    for (genvar k = 0; k < NUM_CHK; k++) begin : g_chk
      assign chk_match[k][e] = bank_match[k];
    end

    // stage 1: ready soon
    assign col_blocked = (i_close_valid && bank == i_close_bank && !aged_r[e]) ||
      (i_drain_valid && addr_r[e].rank == i_drain_rank) ||
      (i_full[e] ? i_wr_block[addr_r[e].rank] : i_rd_block[addr_r[e].rank]);
    assign live = valid_r[e] && pending_r[e] && !fill_wait_r[e] && !i_fence;
    assign open = live && !inflight_r[e];
    assign port_blocked = i_port_act_block[port_r[e]] && !scrub_r[e];
    assign col_soon = hit_r[e] && !col_blocked && (i_full[e] ? i_wr_soon[bank] : i_rd_soon[bank]);
    assign col_rdy_nxt[e] = open && col_soon;
    assign row_rdy_nxt[e] = open && !hit_r[e] && i_miss_ok[bank] &&
      (!(blocked_r[e] || i_claimed[bank]) || aged_r[e]) && !port_blocked &&
      (i_row_allow || aged_r[e] || !i_full[e]) && !row_bank_busy[e] &&
      !(col_bank_busy[e] && !aged_r[e]);

    // Ready soon for the batch rule: the column, or an ACT to a closed bank, with every gate of
    // stage 1 but the cap on rows opened ahead. A stage 3 candidate keeps its bit, so a failed
    // re-check does not look like an empty queue.
    assign soon_nxt[e] = live && !wr_done[e] &&
      (col_soon || (!hit_r[e] && i_act_ok[bank] && !port_blocked));

    // per-entry control state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        blocked_r[e]  <= 1'b0;
        hit_r[e]      <= 1'b0;
        aged_r[e]     <= 1'b0;
        qos_high_r[e] <= 1'b0;
      end else if (alloc[e]) begin
        blocked_r[e]  <= 1'b0;
        hit_r[e]      <= ins_hit;
        aged_r[e]     <= i_age_cap == '0;
        qos_high_r[e] <= alloc_req.qos == QOS_W'(NUM_QOS - 1);
      end else begin
        if ((i_block_valid[0] && i_block_idx[0] == WQ_IDX_W'(e)) ||
            (i_block_valid[1] && i_block_idx[1] == WQ_IDX_W'(e))) begin
          blocked_r[e] <= 1'b1;
        end else if (unblock[e]) begin
          blocked_r[e] <= 1'b0;
        end
        hit_r[e]  <= hit_nxt[e];
        aged_r[e] <= aged_r[e] || age_hit[e];
        if (merge_oh[e] && i_ins.qos == QOS_W'(NUM_QOS - 1)) begin
          qos_high_r[e] <= 1'b1;
        end
      end
    end

    // entry payload
    always_ff @(posedge clk) begin
      if (alloc[e]) begin
        line_r[e] <= alloc_req.line;
        addr_r[e] <= alloc_req.addr;
        port_r[e] <= alloc_req.port;
        due_r[e]  <= i_age_due;
      end
    end

    assign o_line[e] = line_r[e];
  end

  // queue-wide control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r           <= '0;
      scrub_r           <= '0;
      pending_r         <= '0;
      issued_r          <= '0;
      poison_r          <= '0;
      inflight_r        <= '0;
      col_rdy_r         <= '0;
      row_rdy_r         <= '0;
      soon_r            <= '0;
      full_kind_r       <= '0;
      merged_r          <= '0;
      count_r           <= '0;
      ready_r           <= 1'b1;
      free_r            <= 1'b1;
      wins_prev_valid_r <= 1'b0;
    end else begin
      valid_r           <= (valid_r & ~issued_r & ~discard) | alloc;
      scrub_r           <= (scrub_r & ~alloc) | (scrub_alloc ? alloc : '0);
      pending_r         <= (pending_r & ~wr_done & ~discard) | alloc;
      issued_r          <= wr_done;
      count_r           <= i_fence ? '0 : count_r + WQ_CNT_W'(do_alloc) - WQ_CNT_W'(wr_issued);
      ready_r           <= do_alloc ? |(~valid_r & ~alloc_oh & ~spare_oh) : |(~valid_r & ~alloc_oh);
      free_r            <= |(~valid_r & ~alloc);

      poison_r          <= (poison_r | (i_fill_ue ? fill_done : '0)) & ~alloc;
      full_kind_r       <= i_full;
      merged_r          <= merge_oh;

      inflight_r        <= (i_col_take ? pick_any[0] : '0) | (i_row_take ? pick_any[1] : '0);
      col_rdy_r         <= col_rdy_nxt;
      row_rdy_r         <= row_rdy_nxt;
      soon_r            <= soon_nxt;

      wins_prev_valid_r <= do_merge || do_alloc;
    end
  end

  // an RMW entry waits from its read until the fill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_wait_r <= '0;
    end else begin
      fill_wait_r <= ((fill_wait_r & ~fill_done) | rmw_done) & ~discard & ~alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_prev_r <= 1'b0;
    end else begin
      wr_prev_r <= wr_issued;
    end
  end

  always_ff @(posedge clk) begin
    wr_prev_idx_r <= i_col_done.idx[WQ_IDX_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (do_merge || do_alloc) begin
      wins_prev_idx_r  <= o_wbuf_ins_idx;
      wins_prev_line_r <= alloc_req.line;
    end
  end

  assign o_pending = valid_r & pending_r;
  // A poisoned line is never forwarded. Its readers stay tied until the WR issues and then
  // read the poisoned line back from DRAM, so they complete with an error.
  assign o_fwd_ok = valid_r & pending_r & i_full & ~fill_wait_r & ~poison_r;

  // An entry merged in the previous cycle may have a full mask already that full_kind_r does not
  // show yet, so it is not picked for an RMW read in this cycle.
  assign col_base = col_rdy_r & valid_r & pending_r & ~inflight_r & ~(merged_r & ~full_kind_r) &
    (i_write_mode ? '1 : ~full_kind_r);
  assign row_base = row_rdy_r & valid_r & pending_r & ~inflight_r & ~row_bank_busy;

  // Stage 2: reads of the RMW kind also run outside a write batch. As in the read queue's pick,
  // each slot's first candidate is the winner of the half that holds the overall winner, and
  // the second is the other half's winner.
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_half
    assign upper[e] = addr_r[e].bg[HALF_BIT];
  end

  // The class functions are as wide as the read queue, so our vectors go in zero-extended and
  // the picks come back truncated.
  always_comb begin
    logic [RQ_DEPTH-1:0] aged;
    logic [RQ_DEPTH-1:0] qos_high;
    logic [RQ_DEPTH-1:0] col_bg;
    logic [RQ_DEPTH-1:0] row_bg;
    aged        = RQ_DEPTH'(aged_r);
    qos_high    = RQ_DEPTH'(qos_high_r);
    col_bg      = RQ_DEPTH'(same_bg);
    row_bg      = RQ_DEPTH'(row_same_bg);
    pick_req[0] = WQ_DEPTH'(class_select(RQ_DEPTH'(col_base), aged, qos_high, col_bg));
    pick_req[1] = WQ_DEPTH'(class_select(RQ_DEPTH'(row_base), aged, qos_high, row_bg));
    for (int h = 0; h < 2; h++) begin
      logic [WQ_DEPTH-1:0] half;
      half = h == 1 ? upper : ~upper;
      pick_req[2+2*h] = WQ_DEPTH'(class_select(RQ_DEPTH'(col_base & half), aged, qos_high, col_bg));
      pick_req[3+2*h] = WQ_DEPTH'(class_select(RQ_DEPTH'(row_base & half), aged, qos_high, row_bg));
      row_prio[h] = class_of(RQ_DEPTH'(row_base & half), aged, qos_high);
    end
  end

  tmc_age_matrix #(
    .N      (WQ_DEPTH),
    .NUM_REQ(6)
  ) u_age (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_alloc_valid (do_alloc),
    .i_alloc_onehot(alloc_oh),
    .i_req         (pick_req),
    .o_oldest      (pick_oh)
  );

  assign pick_any[0] = pick_oh[2] | pick_oh[4];
  assign pick_any[1] = pick_oh[3] | pick_oh[5];

  // field select of each half's winners
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic       [WQ_DEPTH-1:0] col_oh;
      logic       [WQ_DEPTH-1:0] row_oh;
      logic       [WQ_IDX_W-1:0] col_idx;
      logic       [WQ_IDX_W-1:0] row_idx;
      tmc_daddr_t                col_addr;
      tmc_daddr_t                row_addr;
      logic       [  PORT_W-1:0] port;
      col_oh   = pick_oh[2+2*h];
      row_oh   = pick_oh[3+2*h];
      col_idx  = '0;
      row_idx  = '0;
      col_addr = '0;
      row_addr = '0;
      port     = '0;
      for (int e = 0; e < WQ_DEPTH; e++) begin
        col_idx |= col_oh[e] ? WQ_IDX_W'(e) : '0;
        col_addr |= col_oh[e] ? addr_r[e] : '0;
        row_idx |= row_oh[e] ? WQ_IDX_W'(e) : '0;
        row_addr |= row_oh[e] ? addr_r[e] : '0;
        port |= row_oh[e] ? port_r[e] : '0;
      end

      col_half[h]          = '0;
      col_half[h].valid    = |col_oh;
      col_half[h].wq       = 1'b1;
      col_half[h].kind     = |(col_oh & full_kind_r) ? COL_WR : COL_RMW;
      col_half[h].idx      = RQ_IDX_W'(col_idx);
      col_half[h].addr     = col_addr;
      col_half[h].aged     = |(col_oh & aged_r);

      // the row candidate needs no column address
      row_half[h]          = '0;
      row_half[h].valid    = |row_oh;
      row_half[h].wq       = 1'b1;
      row_half[h].idx      = RQ_IDX_W'(row_idx);
      row_half[h].addr     = row_addr;
      row_half[h].addr.col = '0;
      row_half[h].port     = port;
      row_half[h].scrub    = |(row_oh & scrub_r);
      row_half[h].prio     = row_prio[h];
    end
  end

  assign col_upper_first = |(pick_oh[0] & upper);
  assign row_upper_first = |(pick_oh[1] & upper);

  assign o_col[0]        = col_upper_first ? col_half[1] : col_half[0];
  assign o_col[1]        = col_upper_first ? col_half[0] : col_half[1];
  assign o_row[0]        = row_upper_first ? row_half[1] : row_half[0];
  assign o_row[1]        = row_upper_first ? row_half[0] : row_half[1];

  // stage 3 checks: another write waits for the open row of a candidate's bank
  assign hit_waiting     = valid_r & pending_r & hit_r;

  always_comb begin
    for (int k = 0; k < NUM_CHK; k++) begin
      chk_self_oh[k]               = '0;
      chk_self_oh[k][i_chk_idx[k]] = i_chk_self[k];
      o_chk_hit[k]                 = |(hit_waiting & chk_match[k] & ~chk_self_oh[k]);
    end
  end

  // A column candidate was picked for an RMW read in the cycle a merge went into its entry.
  assign o_rmw_stale[0]        = i_chk_self[CHK_COL] && merged_r[i_chk_idx[CHK_COL]];
  assign o_rmw_stale[1]        = i_chk_self[CHK_COL2] && merged_r[i_chk_idx[CHK_COL2]];

  // an aged entry waits for the open row of either row candidate's bank
  assign o_chk_aged_hit        = |(hit_waiting & aged_r & chk_match[CHK_ROW]);
  assign o_chk_aged_hit_second = |(hit_waiting & aged_r & chk_match[CHK_ROW2]);

  assign o_count               = count_r;
  assign o_aged_any            = |(valid_r & pending_r & aged_r);
  assign o_soon_any            = |soon_r;
  assign o_empty               = valid_r == '0;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_rank_busy[r] = 1'b0;
      for (int e = 0; e < WQ_DEPTH; e++) begin
        o_rank_busy[r] |= valid_r[e] && pending_r[e] && addr_r[e].rank == RANK_W'(r);
      end
    end
  end

`ifndef SYNTHESIS
  // one unissued entry per line
  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_unique
    for (genvar j = i + 1; j < WQ_DEPTH; j++) begin : g_pair
      a_one_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(valid_r[i] && pending_r[i] && valid_r[j] && pending_r[j] && line_r[i] == line_r[j]))
      else $error("two unissued write entries hold one line");
    end
  end

  a_lookup_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_ins_valid && lookup_ok |-> line_r[i_ins.wq_idx] == i_ins.line)
  else $error("write lookup hit names an entry of another line");

  a_lookup_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_ins_valid && i_ins.wq_hit && !i_fence |->
      lookup_ok == pend[i_ins.wq_idx] && (!lookup_ok || lookup_closed == inflight_r[i_ins.wq_idx]))
  else $error("write lookup is older than the previous cycle's table");

  a_no_merge_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    do_merge |-> !inflight_r[merge_idx] && valid_r[merge_idx] && pending_r[merge_idx])
  else $error("merge into a closed write entry");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) do_alloc |-> free_r && !valid_r[alloc_idx])
  else $error("write insert without a free entry");

  a_host_spare :
  assert property (@(posedge clk) disable iff (!rst_n) host_alloc |-> $countones(~valid_r) >= 2)
  else $error("host write allocated with fewer than two free entries");

  a_host_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
    valid_r & ~scrub_r
  ) <= WQ_DEPTH - 1)
  else $error("host writes hold every write queue entry");

  a_scrub_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_alloc && (do_merge || host_alloc)))
  else $error("scrub write taken beside a host write");

  a_wr_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    |wr_done |-> |(wr_done & i_full & valid_r & pending_r & ~fill_wait_r))
  else $error("WR issued for an incomplete or waiting entry");

  a_fill_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_fill_valid && !i_fence |-> fill_wait_r[i_fill_idx])
  else $error("fill for an entry with no RMW read outstanding");

  a_first_overall :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_oh[0] & ~pick_any[0]) == '0 && (pick_oh[1] & ~pick_any[1]) == '0)
  else $error("the overall winner is not the winner of its half");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_r == WQ_CNT_W'($countones(
    valid_r & pending_r
  )))
  else $error("write queue count does not match its entries");
`endif

endmodule
