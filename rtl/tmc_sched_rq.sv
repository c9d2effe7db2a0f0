// Read queue of the scheduler: 64 entries and stage 1 readiness
//
// An entry holds the decoded address, QoS, reorder slot, age stamp and a row-hit bit that the
// command broadcast keeps current. A read that found a queued write to its line is tied to
// that write entry and is forwarded from the write buffer instead of reading DRAM. Stage 1
// registers which entries could issue a column or row command soon. Stage 2, which picks the
// oldest entry of the highest non-empty class for each slot, sits beside us in
// tmc_sched_rq_pick.
module tmc_sched_rq
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
(
  input  logic                                                clk,
  input  logic                                                rst_n,
  input  logic             [      AGE_W-1:0]                  i_age_cap,
  input  logic             [      AGE_W-1:0]                  i_now,
  input  logic             [      AGE_W-1:0]                  i_age_due,
  // insert, already accepted
  input  logic                                                i_ins_valid,
  input  tmc_rd_ins_t                                         i_ins,
  input  logic                                                i_ins_scrub,
  output logic                                                o_ready,
  output logic                                                o_free,
  // write queue view for the tie
  input  logic             [   WQ_DEPTH-1:0]                  i_wq_pending,
  // only the insert assertion reads the lines
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             [   WQ_DEPTH-1:0][LINE_ADDR_W-1:0] i_wq_line,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                                i_wins_valid,
  input  logic             [   WQ_IDX_W-1:0]                  i_wins_idx,
  input  logic             [LINE_ADDR_W-1:0]                  i_wins_line,
  input  logic             [   WQ_DEPTH-1:0]                  i_fwd_ok,
  output logic                                                o_late_tie,
  // stage 1 inputs
  input  tmc_sched_event_t [  NUM_SLOTS-1:0]                  i_event,
  input  logic             [  NUM_BANKS-1:0]                  i_rd_soon,
  input  logic             [  NUM_BANKS-1:0]                  i_miss_ok,
  input  logic             [  NUM_BANKS-1:0]                  i_claimed,
  input  logic             [  NUM_BANKS-1:0]                  i_act_ok,
  input  logic                                                i_credit_ok,
  input  logic                                                i_fence,
  input  logic                                                i_close_valid,
  input  logic             [ BANK_IDX_W-1:0]                  i_close_bank,
  input  logic                                                i_drain_valid,
  input  logic             [     RANK_W-1:0]                  i_drain_rank,
  input  logic                                                i_row_allow,
  input  logic             [  MAX_RANKS-1:0]                  i_rd_block,
  input  logic             [  NUM_PORTS-1:0]                  i_port_act_block,
  // stage 2
  input  logic             [   NUM_CAND-1:0]                  i_avoid_valid,
  input  logic             [   NUM_CAND-1:0][     RANK_W-1:0] i_avoid_rank,
  input  logic             [   NUM_CAND-1:0][       BG_W-1:0] i_avoid_bg,
  output tmc_col_cand_t                                       o_bypass,
  input  logic                                                i_col_take,
  input  logic                                                i_row_take,
  input  logic                                                i_bypass_take,
  // the pick of stage 2 (tmc_sched_rq_pick): the entry an insert takes, the candidates with
  // their class bits and fields, and the two picked entries
  output logic             [   RQ_DEPTH-1:0]                  o_alloc_oh,
  output logic             [   RQ_DEPTH-1:0]                  o_col_base,
  output logic             [   RQ_DEPTH-1:0]                  o_row_base,
  output logic             [   RQ_DEPTH-1:0]                  o_aged,
  output logic             [   RQ_DEPTH-1:0]                  o_qos_high,
  output logic             [   RQ_DEPTH-1:0]                  o_same_bg,
  output logic             [   RQ_DEPTH-1:0]                  o_row_same_bg,
  output logic             [   RQ_DEPTH-1:0]                  o_tied,
  output logic             [   RQ_DEPTH-1:0]                  o_scrub,
  output tmc_daddr_t                                          o_addr               [RQ_DEPTH],
  output logic             [     PORT_W-1:0]                  o_port               [RQ_DEPTH],
  output logic             [  ROB_IDX_W-1:0]                  o_slot               [RQ_DEPTH],
  output logic             [   WQ_IDX_W-1:0]                  o_tie                [RQ_DEPTH],
  input  logic             [            1:0][   RQ_DEPTH-1:0] i_pick,
  // stage 3 results
  // the kind of a finished read does not matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_col_done_t                                       i_col_done,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             [   NUM_CAND-1:0]                  i_block_valid,
  input  logic             [   NUM_CAND-1:0][   RQ_IDX_W-1:0] i_block_idx,
  input  logic             [    NUM_CHK-1:0][ BANK_IDX_W-1:0] i_chk_bank,
  input  logic             [    NUM_CHK-1:0]                  i_chk_busy,
  input  logic             [    NUM_CHK-1:0]                  i_chk_self,
  input  logic             [    NUM_CHK-1:0][   RQ_IDX_W-1:0] i_chk_idx,
  output logic             [    NUM_CHK-1:0]                  o_chk_hit,
  output logic                                                o_chk_aged_hit,
  output logic                                                o_chk_aged_hit_second,
  // status
  output logic             [   RQ_CNT_W-1:0]                  o_count,
  output logic                                                o_aged_any,
  output logic                                                o_soon_any,
  output logic             [  MAX_RANKS-1:0]                  o_rank_busy,
  // error completion after the fence
  output logic                                                o_err_valid,
  output logic             [  ROB_IDX_W-1:0]                  o_err_slot,
  input  logic                                                i_err_ready
);

  // entry state; the wide fields are unpacked so that each entry is a word of its own
  logic              [   RQ_DEPTH-1:0]               valid_r;
  tmc_daddr_t                                        addr_r            [RQ_DEPTH];
  logic              [   RQ_DEPTH-1:0]               qos_high_r;
  logic              [     PORT_W-1:0]               port_r            [RQ_DEPTH];
  logic              [   RQ_DEPTH-1:0]               scrub_r;
  logic              [  ROB_IDX_W-1:0]               slot_r            [RQ_DEPTH];
  logic              [   RQ_DEPTH-1:0]               tied_r;
  logic              [   WQ_IDX_W-1:0]               tie_r             [RQ_DEPTH];
  logic              [   RQ_DEPTH-1:0]               hit_r;
  logic              [   RQ_DEPTH-1:0]               blocked_r;
  logic              [      AGE_W-1:0]               due_r             [RQ_DEPTH];
  logic              [   RQ_DEPTH-1:0]               aged_r;
  logic              [   RQ_DEPTH-1:0]               inflight_r;
  logic              [   RQ_DEPTH-1:0]               col_rdy_r;
  logic              [   RQ_DEPTH-1:0]               row_rdy_r;
  logic              [   RQ_DEPTH-1:0]               soon_r;
  logic              [   RQ_CNT_W-1:0]               count_r;
  logic                                              ready_r;
  logic                                              free_r;

  // previous cycle's write insert and the read inserted beside it
  logic                                              wins_prev_valid_r;
  logic              [   WQ_IDX_W-1:0]               wins_prev_idx_r;
  logic              [LINE_ADDR_W-1:0]               wins_prev_line_r;
  logic                                              new_valid_r;
  logic              [   RQ_DEPTH-1:0]               new_oh_r;
  logic              [LINE_ADDR_W-1:0]               new_line_r;

  logic                                              err_valid_r;
  logic              [  ROB_IDX_W-1:0]               err_slot_r;

  logic              [   RQ_DEPTH-1:0]               alloc_oh;
  logic              [   RQ_IDX_W-1:0]               alloc_idx;
  logic              [   RQ_DEPTH-1:0]               alloc;
  logic                                              ins_hit;
  logic                                              lookup_ok;
  logic                                              tie_prev;
  logic                                              ins_tied;
  logic              [   WQ_IDX_W-1:0]               ins_tie;
  logic                                              late_tie;
  logic              [   RQ_DEPTH-1:0]               late_oh;
  logic                                              late_fwd_ok;
  logic              [   RQ_DEPTH-1:0]               tied_now;

  logic              [   RQ_DEPTH-1:0]               done;
  logic                                              col_rd_done;
  logic                                              err_skip;
  logic              [   RQ_DEPTH-1:0]               err_oh;
  logic                                              err_load;
  logic              [   RQ_DEPTH-1:0]               col_rdy_nxt;
  logic              [   RQ_DEPTH-1:0]               row_rdy_nxt;
  logic              [   RQ_DEPTH-1:0]               col_soon;
  logic              [   RQ_DEPTH-1:0]               soon_nxt;
  logic              [   RQ_DEPTH-1:0]               hit_nxt;
  logic              [   RQ_DEPTH-1:0]               unblock;
  logic              [   RQ_DEPTH-1:0]               age_hit;

  logic              [   RQ_DEPTH-1:0]               col_base;
  logic              [   RQ_DEPTH-1:0]               row_base;
  logic              [   RQ_DEPTH-1:0]               same_bg;
  logic              [   RQ_DEPTH-1:0]               row_same_bg;
  logic              [   RQ_DEPTH-1:0]               row_bank_busy;
  logic              [   RQ_DEPTH-1:0]               col_bank_busy;
  logic              [    NUM_CHK-1:0][RQ_DEPTH-1:0] chk_match;
  logic              [    NUM_CHK-1:0][RQ_DEPTH-1:0] chk_self_oh;
  logic              [   RQ_DEPTH-1:0]               hit_waiting;
  logic              [            1:0][RQ_DEPTH-1:0] pick_oh;
  tmc_event_decode_t                                 ev;

  // allocation
  always_comb begin
    alloc_oh  = '0;
    alloc_idx = '0;
    for (int e = RQ_DEPTH - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        alloc_oh    = '0;
        alloc_oh[e] = 1'b1;
        alloc_idx   = RQ_IDX_W'(e);
      end
    end
  end

  assign alloc       = i_ins_valid ? alloc_oh : '0;
  // A synchronous reset lands at the end of the cycle, so ready is gated with it directly.
  assign o_ready     = ready_r && rst_n;
  assign o_free      = free_r && rst_n;

  // The port looked the line up in the previous cycle's table, and an entry is never reused
  // while it stays valid, so a hit on an entry that is still pending holds the same line.
  assign lookup_ok   = i_ins.req.wq_hit && i_wq_pending[i_ins.req.wq_idx];
  assign tie_prev    = wins_prev_valid_r && wins_prev_line_r == i_ins.req.line;
  // A scrub read has no reorder slot to forward into, so it always reads DRAM.
  assign ins_tied    = !i_ins_scrub && (lookup_ok || tie_prev);
  assign ins_tie     = lookup_ok ? i_ins.req.wq_idx : wins_prev_idx_r;

  // A write to the line inserted in the same cycle is matched one cycle later, from registers,
  // because the write's insert decision comes too late for the read's insert cycle.
  assign late_tie    = new_valid_r && wins_prev_valid_r && wins_prev_line_r == new_line_r;
  assign late_oh     = late_tie ? new_oh_r : '0;
  assign late_fwd_ok = i_fwd_ok[wins_prev_idx_r] && i_credit_ok;
  assign tied_now    = tied_r | late_oh;
  assign o_late_tie  = late_tie;

  // The lookup saw the bank table of the previous cycle, so the last broadcast is applied.
  assign ins_hit     = event_next_hit(ev, i_ins.req.addr, i_ins.req.row_hit);

  // bypass towards stage 3
  always_comb begin
    o_bypass = '0;
    o_bypass.valid = i_ins_valid && !i_ins_scrub && !ins_tied && ins_hit && !i_fence &&
      !i_rd_block[i_ins.req.addr.rank] &&
      !(i_close_valid && bank_index(i_ins.req.addr) == i_close_bank) &&
      !(i_drain_valid && i_ins.req.addr.rank == i_drain_rank);
    o_bypass.kind = COL_RD;
    o_bypass.idx = alloc_idx;
    o_bypass.addr = i_ins.req.addr;
    o_bypass.slot = i_ins.slot;
    o_bypass.aged = i_age_cap == '0;
  end

  // completions
  assign col_rd_done = i_col_done.valid && !i_col_done.wq;

  always_comb begin
    done = err_load ? err_oh : '0;
    if (col_rd_done) begin
      done[i_col_done.idx] = 1'b1;
    end
  end

  // error completion after the fence, one per cycle
  always_comb begin
    err_oh = '0;
    for (int e = RQ_DEPTH - 1; e >= 0; e--) begin
      if (valid_r[e]) begin
        err_oh    = '0;
        err_oh[e] = 1'b1;
      end
    end
  end

  assign err_load = i_fence && (!err_valid_r || i_err_ready) && |valid_r;

  // A scrub read has no reorder slot, so it leaves the queue the same way but sends nothing.
  assign err_skip = |(err_oh & scrub_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_r <= 1'b0;
      err_slot_r  <= '0;
    end else if (!err_valid_r || i_err_ready) begin
      err_valid_r <= err_load && !err_skip;
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (err_oh[e]) begin
          err_slot_r <= slot_r[e];
        end
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_slot  = err_slot_r;

  // broadcast commands, decoded once for all entries
  assign ev          = event_decode(i_event);

  // Per entry: row-hit and block tracking, the age stamp, the bank compares against the
  // stage 3 candidates and the stage 1 readiness.
  for (genvar e = 0; e < RQ_DEPTH; e++) begin : g_entry
    logic [BANK_IDX_W-1:0] bank;
    logic [   NUM_CHK-1:0] bank_match;
    logic                  col_blocked;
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
      (i_drain_valid && addr_r[e].rank == i_drain_rank) || i_rd_block[addr_r[e].rank];
    assign open = valid_r[e] && !inflight_r[e] && !i_fence;
    assign port_blocked = i_port_act_block[port_r[e]] && !scrub_r[e];
    assign col_soon[e] = late_oh[e] ? late_fwd_ok :
      tied_r[e] ? (i_fwd_ok[tie_r[e]] && i_credit_ok) :
                  (hit_r[e] && i_rd_soon[bank] && !col_blocked);
    assign col_rdy_nxt[e] = open && col_soon[e];
    assign row_rdy_nxt[e] = open && !tied_now[e] && !hit_r[e] && i_miss_ok[bank] &&
      (!(blocked_r[e] || i_claimed[bank]) || aged_r[e]) && !port_blocked &&
      (i_row_allow || aged_r[e]) && !row_bank_busy[e] && !(col_bank_busy[e] && !aged_r[e]);

    // Ready soon for the batch rule: the column, or an ACT to a closed bank, with every gate of
    // stage 1 but the cap on rows opened ahead. A stage 3 candidate keeps its bit, so a failed
    // re-check does not look like an empty queue. A tied read never counts, as its forward puts
    // nothing on the slots.
    assign soon_nxt[e] = valid_r[e] && !i_fence && !done[e] && !tied_now[e] &&
      (col_soon[e] || (!hit_r[e] && i_act_ok[bank] && !port_blocked));

    // per-entry control state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tied_r[e]    <= 1'b0;
        blocked_r[e] <= 1'b0;
        hit_r[e]     <= 1'b0;
        aged_r[e]    <= 1'b0;
      end else if (alloc[e]) begin
        tied_r[e]    <= ins_tied;
        blocked_r[e] <= 1'b0;
        hit_r[e]     <= ins_hit;
        aged_r[e]    <= i_age_cap == '0;
      end else begin
        if (late_oh[e]) begin
          tied_r[e] <= 1'b1;
        end else if (ev.wr_valid && ev.wr_idx == tie_r[e]) begin
          tied_r[e] <= 1'b0;
        end
        if ((i_block_valid[0] && i_block_idx[0] == RQ_IDX_W'(e)) ||
            (i_block_valid[1] && i_block_idx[1] == RQ_IDX_W'(e))) begin
          blocked_r[e] <= 1'b1;
        end else if (unblock[e]) begin
          blocked_r[e] <= 1'b0;
        end
        hit_r[e]  <= hit_nxt[e];
        aged_r[e] <= aged_r[e] || age_hit[e];
      end
    end

    // entry payload
    always_ff @(posedge clk) begin
      if (alloc[e]) begin
        addr_r[e]     <= i_ins.req.addr;
        qos_high_r[e] <= i_ins.req.qos == QOS_W'(NUM_QOS - 1);
        port_r[e]     <= i_ins.req.port;
        slot_r[e]     <= i_ins.slot;
        tie_r[e]      <= ins_tie;
        due_r[e]      <= i_age_due;
      end else if (late_oh[e]) begin
        tie_r[e] <= wins_prev_idx_r;
      end
    end
  end

  // queue-wide control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r           <= '0;
      scrub_r           <= '0;
      inflight_r        <= '0;
      col_rdy_r         <= '0;
      row_rdy_r         <= '0;
      soon_r            <= '0;
      count_r           <= '0;
      ready_r           <= 1'b1;
      free_r            <= 1'b1;
      wins_prev_valid_r <= 1'b0;
      new_valid_r       <= 1'b0;
    end else begin
      valid_r <= (valid_r & ~done) | alloc;
      inflight_r <= (i_col_take ? pick_oh[0] : '0) | (i_row_take ? pick_oh[1] : '0) |
        (i_bypass_take ? alloc : '0);
      col_rdy_r <= col_rdy_nxt;
      row_rdy_r <= row_rdy_nxt;
      soon_r <= soon_nxt;
      // an error completion and a column command never meet, as the fence stops the column slot
      count_r <= count_r + RQ_CNT_W'(i_ins_valid) - RQ_CNT_W'(err_load) - RQ_CNT_W'(col_rd_done);
      scrub_r <= (scrub_r & ~done) | (i_ins_scrub ? alloc : '0);
      // The last free entry is kept for the scrubber, so a host read needs two. Entries freed
      // in this cycle are not counted until the next one.
      ready_r <= i_ins_valid ? count_r <= RQ_CNT_W'(RQ_DEPTH - 3) :
        count_r <= RQ_CNT_W'(RQ_DEPTH - 2);
      free_r <= |(~valid_r & ~alloc);
      wins_prev_valid_r <= i_wins_valid;
      new_valid_r <= i_ins_valid && !ins_tied && !i_ins_scrub;
    end
  end

  always_ff @(posedge clk) begin
    if (i_wins_valid) begin
      wins_prev_idx_r  <= i_wins_idx;
      wins_prev_line_r <= i_wins_line;
    end
    if (i_ins_valid) begin
      new_oh_r   <= alloc_oh;
      new_line_r <= i_ins.req.line;
    end
  end

  assign col_base      = col_rdy_r & valid_r & ~inflight_r;
  assign row_base      = row_rdy_r & valid_r & ~inflight_r & ~row_bank_busy;

  // stage 2 runs beside the queue
  assign o_alloc_oh    = alloc_oh;
  assign o_col_base    = col_base;
  assign o_row_base    = row_base;
  assign o_aged        = aged_r;
  assign o_qos_high    = qos_high_r;
  assign o_same_bg     = same_bg;
  assign o_row_same_bg = row_same_bg;
  assign o_tied        = tied_r;
  assign o_scrub       = scrub_r;
  assign o_addr        = addr_r;
  assign o_port        = port_r;
  assign o_slot        = slot_r;
  assign o_tie         = tie_r;
  assign pick_oh       = i_pick;

  // stage 3 checks: another read waits for the open row of a candidate's bank
  assign hit_waiting   = valid_r & hit_r & ~tied_now;

  always_comb begin
    for (int k = 0; k < NUM_CHK; k++) begin
      chk_self_oh[k]               = '0;
      chk_self_oh[k][i_chk_idx[k]] = i_chk_self[k];
      o_chk_hit[k]                 = |(hit_waiting & chk_match[k] & ~chk_self_oh[k]);
    end
  end

  // an aged entry waits for the open row of the row candidate's bank
  always_comb begin
    o_chk_aged_hit = 1'b0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (hit_waiting[e] && aged_r[e] && chk_match[CHK_ROW][e]) begin
        o_chk_aged_hit = 1'b1;
      end
    end
  end

  assign o_chk_aged_hit_second = |(hit_waiting & aged_r & chk_match[CHK_ROW2]);

  assign o_count               = count_r;
  assign o_aged_any            = |(valid_r & aged_r);
  assign o_soon_any            = |soon_r;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_rank_busy[r] = 1'b0;
      for (int e = 0; e < RQ_DEPTH; e++) begin
        o_rank_busy[r] |= valid_r[e] && addr_r[e].rank == RANK_W'(r);
      end
    end
  end

`ifndef SYNTHESIS
  a_insert_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_ins_valid |-> free_r && !valid_r[alloc_idx])
  else $error("read insert without a free entry");

  a_host_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_ins_valid && !i_ins_scrub |-> ready_r && count_r <= RQ_CNT_W'(RQ_DEPTH - 2))
  else $error("host read inserted with fewer than two free entries");

  a_host_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
    valid_r & ~scrub_r
  ) <= RQ_DEPTH - 1)
  else $error("host reads hold every read queue entry");

  a_lookup_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_ins_valid && lookup_ok |-> i_wq_line[i_ins.req.wq_idx] == i_ins.req.line)
  else $error("read lookup hit names an entry of another line");

  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_col_done.valid && !i_col_done.wq |-> valid_r[i_col_done.idx] && inflight_r[i_col_done.idx])
  else $error("read issued from an entry that was not a candidate");

  a_take_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!i_col_take || |pick_oh[0]) && (!i_row_take || |pick_oh[1]))
  else $error("stage 2 took a read candidate that was not picked");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_r == RQ_CNT_W'($countones(valid_r)))
  else $error("read queue count does not match its entries");

  a_err_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) o_err_valid |-> i_fence)
  else $error("error completion without the fence");
`endif

endmodule
