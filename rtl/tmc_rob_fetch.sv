// Burst table and line fetch of one port. Every slot allocated for the port is appended to a
// ring, so the lines of a burst sit at consecutive ring positions. A burst is picked once the
// bursts of its ID before it have been picked, its first line is present or hinted, and it is
// fully allocated or the oldest of the port. Table entries come from a free vector and are
// freed once their burst has left R, and a linked list keeps the live ones in AR order for the
// oldest-burst rule. The pick is registered and reads the burst record from a RAM, and in the
// next cycle the record goes to the beat side and the walker, which fetches the lines in beat
// order.
module tmc_rob_fetch
  import tmc_pkg::*;
  import tmc_rob_pkg::*;
#(
  parameter int ID_W = 8
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  // descriptors
  input  logic                                              i_desc_valid,
  output logic                                              o_desc_ready,
  input  logic           [       ID_W-1:0]                  i_desc_id,
  input  tmc_ar_desc_t                                      i_desc,
  // allocation, at most one bank per cycle
  input  logic           [     NUM_SC-1:0]                  i_alloc,
  input  logic           [     NUM_SC-1:0][  ROB_IDX_W-1:0] i_alloc_slot,
  output logic           [BURST_IDX_W-1:0]                  o_alloc_burst,
  output logic                                              o_alloc_first,
  output logic                                              o_ring_ok,
  // line state of both banks
  input  logic           [     NUM_SC-1:0][  ROB_DEPTH-1:0] i_present,
  input  logic           [     NUM_SC-1:0]                  i_first_done,
  input  logic           [     NUM_SC-1:0][BURST_IDX_W-1:0] i_first_burst,
  input  logic           [     NUM_SC-1:0]                  i_hint_valid,
  input  logic           [     NUM_SC-1:0][  ROB_IDX_W-1:0] i_hint_slot,
  input  logic           [     NUM_SC-1:0]                  i_hint_first,
  input  logic           [     NUM_SC-1:0][BURST_IDX_W-1:0] i_hint_burst,
  // bank read
  output logic                                              o_rd_req,
  output tmc_rob_loc_t                                      o_rd_loc,
  input  logic                                              i_rd_grant,
  // towards the beat side
  input  logic                                              i_fetch_ok,
  output logic                                              o_fetch_valid,
  output tmc_rob_fetch_t                                    o_fetch,
  input  logic                                              i_start_ready,
  output logic                                              o_start_valid,
  output tmc_rob_start_t                                    o_start,
  output logic           [       ID_W-1:0]                  o_start_id,
  input  logic                                              i_retire,
  input  logic           [BURST_IDX_W-1:0]                  i_retire_burst
);

  localparam int CNT_W = BURST_IDX_W + 1;

  // burst table
  logic           [     BURSTS-1:0]                  live_r;
  logic           [     BURSTS-1:0]                  live_nxt;
  logic           [     BURSTS-1:0]                  started_r;
  logic           [     BURSTS-1:0]                  started_nxt;
  logic           [     BURSTS-1:0]                  pred_r;
  logic           [     BURSTS-1:0]                  pred_nxt;
  logic           [     BURSTS-1:0]                  succ_valid_r;
  logic           [     BURSTS-1:0]                  succ_valid_nxt;
  logic           [     BURSTS-1:0]                  id_tail_r;
  logic           [     BURSTS-1:0]                  id_tail_nxt;
  logic           [     BURSTS-1:0]                  alloc_done_r;
  logic           [     BURSTS-1:0]                  alloc_done_nxt;
  logic           [     BURSTS-1:0]                  first_ready_r;
  logic           [     BURSTS-1:0]                  first_ready_nxt;
  logic           [     BURSTS-1:0]                  err_r;
  logic           [     BURSTS-1:0]                  revisit_r;
  logic           [     BURSTS-1:0][BURST_IDX_W-1:0] succ_r;
  logic           [     BURSTS-1:0][       ID_W-1:0] id_r;
  logic           [BURST_IDX_W-1:0]                  push_ptr_r;
  logic           [BURST_IDX_W-1:0]                  push_ptr_nxt;
  logic           [     BURSTS-1:0]                  entry_free;
  logic           [BURST_IDX_W-1:0]                  entry_first;
  logic                                              retire_r;
  logic           [BURST_IDX_W-1:0]                  retire_burst_r;
  logic           [      CNT_W-1:0]                  count_r;
  logic           [      CNT_W-1:0]                  count_nxt;
  logic                                              desc_ready_r;
  tmc_rob_burst_t                                    desc_rec;
  tmc_rob_burst_t                                    rec;
  logic           [       ID_W-1:0]                  rec_id;
  logic           [ RING_IDX_W-1:0]                  push_pos_r;

  // AR order of live entries
  logic           [     BURSTS-1:0][BURST_IDX_W-1:0] age_prev_r;
  logic           [     BURSTS-1:0][BURST_IDX_W-1:0] age_next_r;
  logic           [BURST_IDX_W-1:0]                  head_r;
  logic           [BURST_IDX_W-1:0]                  head_nxt;
  logic           [BURST_IDX_W-1:0]                  tail_r;
  logic           [BURST_IDX_W-1:0]                  tail_nxt;
  logic           [BURST_IDX_W-1:0]                  unlink_prev;
  logic           [BURST_IDX_W-1:0]                  unlink_next;
  logic                                              unlink_head;
  logic                                              unlink_tail;
  logic           [BURST_IDX_W-1:0]                  order_tail;
  logic                                              order_empty;

  // line ring
  logic           [ RING_DEPTH-1:0]                  ring_valid_r;
  logic           [ RING_DEPTH-1:0]                  ring_valid_nxt;
  logic           [ RING_IDX_W-1:0]                  ring_raddr;
  logic                                              ring_clash;
  logic                                              ring_clash_r;
  tmc_rob_loc_t                                      ring_clash_loc_r;
  tmc_rob_loc_t                                      ring_rdata;
  logic           [ RING_IDX_W-1:0]                  wpos_r;
  logic           [ RING_IDX_W-1:0]                  wpos_nxt;
  logic                                              ring_ok_r;

  // allocation order
  logic                                              afifo_push;
  logic                                              afifo_pop;
  logic                                              afifo_empty;
  tmc_rob_alloc_t                                    afifo_in;
  tmc_rob_alloc_t                                    afifo_head;
  tmc_rob_alloc_t [            1:0]                  aq_r;
  logic           [            1:0]                  aq_count_r;
  logic           [            1:0]                  aq_kept;
  logic                                              aq_direct;
  logic                                              aram_we;
  logic                                              aram_re;
  logic                                              aram_pend_r;
  logic           [BURST_IDX_W-1:0]                  aram_wr_r;
  logic           [BURST_IDX_W-1:0]                  aram_rd_r;
  logic           [      CNT_W-1:0]                  aram_count_r;
  tmc_rob_alloc_t                                    aram_rdata;
  logic           [   BLINES_W-1:0]                  alloc_cnt_r;
  logic           [   BLINES_W-1:0]                  alloc_cnt_nxt;
  logic                                              alloc_any;
  tmc_rob_loc_t                                      alloc_loc;

  // walker
  logic                                              walk_active_r;
  logic                                              walk_active_nxt;
  logic           [ RING_IDX_W-1:0]                  walk_base_r;
  logic           [ RING_IDX_W-1:0]                  walk_base_nxt;
  logic           [ RING_IDX_W-1:0]                  walk_k_r;
  logic           [ RING_IDX_W-1:0]                  walk_k_nxt;
  logic           [ RING_IDX_W-1:0]                  walk_kmask_r;
  logic           [ RING_IDX_W-1:0]                  walk_kmask_nxt;
  logic           [   VISITS_W-1:0]                  walk_visit_r;
  logic           [   VISITS_W-1:0]                  walk_visit_nxt;
  logic           [   VISITS_W-1:0]                  walk_visits_r;
  logic           [   VISITS_W-1:0]                  walk_visits_nxt;
  logic                                              walk_revisit_r;
  logic                                              walk_revisit_nxt;
  logic           [ RING_IDX_W-1:0]                  walk_pos;
  tmc_rob_loc_t                                      walk_loc;
  logic                                              walk_loc_valid;
  logic                                              walk_present;
  logic                                              walk_hint;
  logic                                              walk_bypass;
  logic                                              walk_fire;
  logic                                              walk_last;
  logic                                              walk_free;
  logic                                              walk_done;
  logic           [            1:0]                  next_count_r;
  tmc_rob_walk_t  [            1:0]                  next_r;
  logic                                              next_take;
  logic                                              next_put;
  tmc_rob_walk_t                                     rec_walk;
  logic                                              rec_walks;

  // selection
  logic           [     BURSTS-1:0]                  ready_base;
  logic           [     BURSTS-1:0]                  elig;
  logic                                              prio_valid;
  logic                                              pick_free;
  logic                                              hint_found;
  logic           [       SC_W-1:0]                  hint_bank;
  logic                                              hint_start;
  logic           [BURST_IDX_W-1:0]                  hint_sel;
  logic           [     BURSTS-1:0]                  elig_rot;
  logic           [BURST_IDX_W-1:0]                  sel_off;
  logic           [BURST_IDX_W-1:0]                  sel;
  logic                                              sel_valid;
  tmc_rob_loc_t                                      sel_loc;
  logic                                              pick;
  logic           [BURST_IDX_W-1:0]                  pick_idx;
  logic                                              pick_r;
  logic                                              pick_hint_r;
  logic           [BURST_IDX_W-1:0]                  pick_sel_r;

  // descriptor decode
  logic                                              desc_push;
  logic                                              desc_err;
  logic                                              desc_wrap;
  logic           [    BADDR_W-1:0]                  desc_bytes;
  // only the line bits of the last beat address and of the WRAP size are used
  // verilator lint_off UNUSEDSIGNAL
  logic           [    BADDR_W-1:0]                  desc_last;
  logic           [    BADDR_W-1:0]                  desc_wrap_bytes;
  // verilator lint_on UNUSEDSIGNAL
  logic           [            5:0]                  desc_span;
  logic           [   VISITS_W-1:0]                  desc_incr_visits;
  logic           [            3:0]                  desc_wrap_lines;
  logic           [            3:0]                  desc_wrap_log;
  logic           [   WRAP_K_W-1:0]                  desc_kmask;
  logic                                              desc_revisit;
  logic           [   VISITS_W-1:0]                  desc_visits;
  logic           [   BLINES_W-1:0]                  desc_lines;
  logic           [     BURSTS-1:0]                  id_match;
  logic                                              link_valid;
  logic           [BURST_IDX_W-1:0]                  link_idx;

  // descriptor decode
  always_comb begin
    desc_push  = i_desc_valid && desc_ready_r;
    desc_err   = i_desc.resp != AXI_RESP_OKAY;
    desc_wrap  = i_desc.burst == AXI_BURST_WRAP;
    desc_bytes = BADDR_W'(1) << i_desc.size;
    desc_last  = (i_desc.addr & ~(desc_bytes - 1'b1)) + (BADDR_W'(i_desc.len) << i_desc.size);
    if (i_desc.len == '0) begin
      desc_last = i_desc.addr;
    end
    desc_span        = desc_last[11:6] - i_desc.addr[11:6];
    desc_incr_visits = {1'b0, desc_span} + 1'b1;

    desc_wrap_bytes  = (BADDR_W'(i_desc.len) + 1'b1) << i_desc.size;
    desc_wrap_lines  = desc_wrap_bytes[9:6];

    // log2 of the WRAP window, whose length is 2, 4, 8 or 16 beats
    desc_wrap_log    = 4'(i_desc.size) + 4'd1;
    if (i_desc.len[3]) begin
      desc_wrap_log = 4'(i_desc.size) + 4'd4;
    end else if (i_desc.len[2]) begin
      desc_wrap_log = 4'(i_desc.size) + 4'd3;
    end else if (i_desc.len[1]) begin
      desc_wrap_log = 4'(i_desc.size) + 4'd2;
    end
    desc_kmask = '0;
    if (desc_wrap_lines > 4'd1) begin
      desc_kmask = WRAP_K_W'(desc_wrap_lines - 1'b1);
    end
    desc_revisit = desc_wrap && (desc_wrap_lines > 4'd1) && (i_desc.addr[5:0] != '0);

    if (desc_err) begin
      desc_visits = '0;
    end else if (desc_wrap) begin
      desc_visits = (desc_wrap_lines > 4'd1) ? VISITS_W'(desc_wrap_lines) : VISITS_W'(1);
      desc_visits = desc_visits + VISITS_W'(desc_revisit);
    end else begin
      desc_visits = desc_incr_visits;
    end
    desc_lines = desc_err ? '0 : i_desc.nlines;
  end

  // same-ID link to the youngest burst not yet picked
  always_comb begin
    link_valid = 1'b0;
    link_idx   = '0;
    for (int e = 0; e < BURSTS; e++) begin
      id_match[e] = live_r[e] && !started_r[e] && !(pick_r && (pick_sel_r == BURST_IDX_W'(e)))
          && id_tail_r[e] && (id_r[e] == i_desc_id);
      if (id_match[e]) begin
        link_valid = 1'b1;
        link_idx   = BURST_IDX_W'(e);
      end
    end
  end

  // allocation
  always_comb begin
    alloc_any      = |i_alloc;
    alloc_loc.bank = i_alloc[1];
    alloc_loc.slot = i_alloc_slot[i_alloc[1]];
    afifo_push     = desc_push && (desc_lines != '0);
    afifo_in.burst = push_ptr_r;
    afifo_in.lines = desc_lines;
    afifo_pop      = alloc_any && (alloc_cnt_r + 1'b1 == afifo_head.lines);
    alloc_cnt_nxt  = alloc_cnt_r;
    if (alloc_any) begin
      alloc_cnt_nxt = afifo_pop ? '0 : alloc_cnt_r + 1'b1;
    end
    wpos_nxt = wpos_r + RING_IDX_W'(alloc_any);
  end

  assign o_alloc_burst = afifo_head.burst;
  assign o_alloc_first = alloc_cnt_r == '0;

  // Allocation order. The two oldest entries sit in flops and the rest in a RAM, which refills
  // them one cycle after its read. A push goes straight to the flops while the RAM and its read
  // are empty, so an entry is at the head one cycle after its push.
  always_comb begin
    afifo_empty = aq_count_r == '0;
    afifo_head  = aq_r[0];
    aq_kept     = aq_count_r - 2'(afifo_pop);
    aq_direct   = afifo_push && (aram_count_r == '0) && !aram_pend_r && (aq_kept != 2'd2);
    aram_we     = afifo_push && !aq_direct;
    aram_re     = (aram_count_r != '0) && (aq_kept + 2'(aram_pend_r) < 2'd2);
  end

  tmc_ram_1r1w #(
    .WIDTH($bits(tmc_rob_alloc_t)),
    .DEPTH(BURSTS)
  ) u_alloc_order (
    .clk    (clk),
    .i_we   (aram_we),
    .i_waddr(aram_wr_r),
    .i_wdata(afifo_in),
    .i_re   (aram_re),
    .i_raddr(aram_rd_r),
    .o_rdata(aram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aq_count_r   <= '0;
      aram_pend_r  <= 1'b0;
      aram_wr_r    <= '0;
      aram_rd_r    <= '0;
      aram_count_r <= '0;
    end else begin
      aq_count_r   <= aq_kept + 2'(aram_pend_r) + 2'(aq_direct);
      aram_pend_r  <= aram_re;
      aram_wr_r    <= aram_wr_r + BURST_IDX_W'(aram_we);
      aram_rd_r    <= aram_rd_r + BURST_IDX_W'(aram_re);
      aram_count_r <= aram_count_r + CNT_W'(aram_we) - CNT_W'(aram_re);
    end
  end

  always_ff @(posedge clk) begin
    if (afifo_pop) begin
      aq_r[0] <= aq_r[1];
    end
    if (aram_pend_r) begin
      aq_r[aq_kept[0]] <= aram_rdata;
    end else if (aq_direct) begin
      aq_r[aq_kept[0]] <= afifo_in;
    end
  end

  // burst records, written at push and read at pick
  assign desc_rec.addr     = i_desc.addr;
  assign desc_rec.len      = i_desc.len;
  assign desc_rec.size     = i_desc.size;
  assign desc_rec.wrap     = desc_wrap;
  assign desc_rec.wrap_log = desc_wrap_log;
  assign desc_rec.resp     = i_desc.resp;
  assign desc_rec.visits   = desc_visits;
  assign desc_rec.revisit  = desc_revisit;
  assign desc_rec.kmask    = desc_kmask;

  // Lines take ring positions in allocation order, which is descriptor order, so the first
  // line's position is known at push as the running line count.
  assign desc_rec.base     = push_pos_r;

  tmc_ram_1r1w #(
    .WIDTH(ID_W + $bits(tmc_rob_burst_t)),
    .DEPTH(BURSTS)
  ) u_records (
    .clk    (clk),
    .i_we   (desc_push),
    .i_waddr(push_ptr_r),
    .i_wdata({i_desc_id, desc_rec}),
    .i_re   (pick),
    .i_raddr(pick_idx),
    .o_rdata({rec_id, rec})
  );

  // walker lookup
  always_comb begin
    walk_pos       = walk_base_r + walk_k_r;
    walk_loc       = ring_clash_r ? ring_clash_loc_r : ring_rdata;
    walk_loc_valid = walk_active_r && ring_valid_r[walk_pos];
    walk_present   = i_present[walk_loc.bank][walk_loc.slot];
    walk_hint      = i_hint_valid[walk_loc.bank] && (i_hint_slot[walk_loc.bank] == walk_loc.slot);
    o_rd_req       = walk_loc_valid && walk_present && i_fetch_ok;
    o_rd_loc       = walk_loc;
    walk_bypass    = walk_loc_valid && walk_hint && i_fetch_ok;
    walk_fire      = (o_rd_req && i_rd_grant) || walk_bypass;
    walk_last      = walk_visit_r + 1'b1 == walk_visits_r;

    // the first visit of a revisited line keeps its slot
    walk_free      = !(walk_revisit_r && (walk_visit_r == '0));
    walk_done      = !walk_active_r || (walk_fire && walk_last);
  end

  // AR order. A retired entry leaves the list one cycle after its last beat, so the head may
  // still name it for that cycle, which only delays a partly allocated start.
  always_comb begin
    unlink_prev = age_prev_r[retire_burst_r];
    unlink_next = age_next_r[retire_burst_r];
    unlink_head = retire_r && (head_r == retire_burst_r);
    unlink_tail = retire_r && (tail_r == retire_burst_r);
    order_empty = (count_r == '0) || (retire_r && (count_r == CNT_W'(1)));
    order_tail  = unlink_tail ? unlink_prev : tail_r;
    head_nxt    = unlink_head ? unlink_next : head_r;
    tail_nxt    = order_tail;
    if (desc_push) begin
      if (order_empty) begin
        head_nxt = push_ptr_r;
      end
      tail_nxt = push_ptr_r;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_r && !unlink_head) begin
      age_next_r[unlink_prev] <= unlink_next;
    end
    if (retire_r && !unlink_tail) begin
      age_prev_r[unlink_next] <= unlink_prev;
    end
    if (desc_push && !order_empty) begin
      age_next_r[order_tail] <= push_ptr_r;
      age_prev_r[push_ptr_r] <= order_tail;
    end
  end

  // Entry allocation. The next entry is chosen from registered state only: the entries free
  // now or freed this cycle, less the one on offer.
  always_comb begin
    entry_free = ~live_r;
    if (retire_r) begin
      entry_free[retire_burst_r] = 1'b1;
    end
    if (desc_ready_r) begin
      entry_free[push_ptr_r] = 1'b0;
    end
    entry_first = '0;
    for (int e = BURSTS - 1; e >= 0; e--) begin
      if (entry_free[e]) begin
        entry_first = BURST_IDX_W'(e);
      end
    end
    push_ptr_nxt = (desc_push || !desc_ready_r) ? entry_first : push_ptr_r;
  end

  // selection
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      ready_base[e] = live_r[e] && !started_r[e] && !pred_r[e] &&
        !(pick_r && (pick_sel_r == BURST_IDX_W'(e))) &&
        (alloc_done_r[e] || (head_r == BURST_IDX_W'(e)));
      elig[e] = ready_base[e] && (err_r[e] || first_ready_r[e]);
    end

    for (int i = 0; i < BURSTS; i++) begin
      elig_rot[i] = elig[BURST_IDX_W'(i)+head_r];
    end
    sel_off = '0;
    for (int i = BURSTS - 1; i >= 0; i--) begin
      if (elig_rot[i]) begin
        sel_off = BURST_IDX_W'(i);
      end
    end
    prio_valid = |elig;
    sel        = sel_off + head_r;

    // A pick is made only while its record and the one in flight both find a place in the
    // walker queue and in the start queue.
    pick_free  = i_start_ready && (32'(next_count_r) + 32'(pick_r) <= 1);
    sel_valid  = pick_free && prio_valid;

    // A burst whose first line is hinted starts on a bypass, but only when nothing else is
    // ready. The hint names its burst directly, which keeps the hint off the priority search.
    // With first-line hints from both banks in one cycle, bank 0 is tried.
    hint_bank  = SC_W'(!(i_hint_valid[0] && i_hint_first[0]));
    hint_sel   = i_hint_burst[hint_bank];
    hint_found = 1'b0;
    if (i_hint_valid[hint_bank] && i_hint_first[hint_bank] && ready_base[hint_sel]) begin
      hint_found = 1'b1;
    end
    hint_start   = pick_free && !pick_r && (next_count_r == '0) && !prio_valid && hint_found &&
      !walk_active_r && i_fetch_ok;
    sel_loc.bank = hint_bank;
    sel_loc.slot = i_hint_slot[hint_bank];

    pick = sel_valid || hint_start;
    pick_idx = prio_valid ? sel : hint_sel;
  end

  // picked record, one cycle after the pick
  always_comb begin
    o_start_valid = pick_r;
    o_start.burst = pick_sel_r;
    o_start.addr  = rec.addr;
    o_start.len   = rec.len;
    o_start.size  = rec.size;
    o_start.wrap  = rec.wrap;
    for (int i = 0; i < BADDR_W; i++) begin
      o_start.wrap_mask[i] = 4'(i) < rec.wrap_log;
    end
    o_start.err_burst = rec.resp != AXI_RESP_OKAY;
    o_start.resp      = rec.resp;
    o_start_id        = rec_id;

    rec_walks         = pick_r && (rec.visits != '0);
    rec_walk.base     = rec.base;
    rec_walk.kmask    = rec.wrap ? RING_IDX_W'(rec.kmask) : '1;
    rec_walk.visits   = rec.visits;
    rec_walk.revisit  = rec.revisit;
  end

  // Fetch record. A hinted start needs an idle walker, so the registered walker state picks
  // the source and the late fire signals only qualify it.
  always_comb begin
    o_fetch_valid = walk_fire || hint_start;
    o_fetch       = '0;
    if (walk_active_r) begin
      o_fetch.loc    = walk_loc;
      o_fetch.free   = walk_free;
      o_fetch.bypass = walk_bypass;
    end else begin
      o_fetch.loc    = sel_loc;
      o_fetch.free   = !revisit_r[hint_sel];
      o_fetch.bypass = 1'b1;
    end
  end

  // table, ring and walker next state
  always_comb begin
    live_nxt         = live_r;
    started_nxt      = started_r;
    pred_nxt         = pred_r;
    succ_valid_nxt   = succ_valid_r;
    id_tail_nxt      = id_tail_r;
    alloc_done_nxt   = alloc_done_r;
    first_ready_nxt  = first_ready_r;
    ring_valid_nxt   = ring_valid_r;
    walk_active_nxt  = walk_active_r;
    walk_base_nxt    = walk_base_r;
    walk_k_nxt       = walk_k_r;
    walk_kmask_nxt   = walk_kmask_r;
    walk_visit_nxt   = walk_visit_r;
    walk_visits_nxt  = walk_visits_r;
    walk_revisit_nxt = walk_revisit_r;
    count_nxt        = count_r;

    // first lines written
    for (int b = 0; b < NUM_SC; b++) begin
      if (i_first_done[b]) begin
        first_ready_nxt[i_first_burst[b]] = 1'b1;
      end
    end

    // allocation
    if (alloc_any) begin
      ring_valid_nxt[wpos_r] = 1'b1;
      if (afifo_pop) begin
        alloc_done_nxt[afifo_head.burst] = 1'b1;
      end
    end

    // walker step
    if (walk_fire) begin
      walk_visit_nxt = walk_visit_r + 1'b1;
      walk_k_nxt     = (walk_k_r + 1'b1) & walk_kmask_r;
      if (walk_last) begin
        walk_active_nxt = 1'b0;
      end
      if (walk_free) begin
        ring_valid_nxt[walk_pos] = 1'b0;
      end
    end

    // A pick is marked and releases its same-ID successor one cycle later, which is safe
    // because no other pick is made in that cycle.
    if (pick_r) begin
      started_nxt[pick_sel_r] = 1'b1;
      if (succ_valid_r[pick_sel_r]) begin
        pred_nxt[succ_r[pick_sel_r]] = 1'b0;
      end
    end

    // Walker start. A hinted burst has its first line on the fetch port already, so its walk
    // begins at the second visit.
    next_take = walk_done && (next_count_r != '0);
    next_put  = rec_walks && !(walk_done && (next_count_r == '0));
    if (walk_done) begin
      if (next_count_r != '0) begin
        walk_active_nxt  = 1'b1;
        walk_base_nxt    = next_r[0].base;
        walk_kmask_nxt   = next_r[0].kmask;
        walk_visits_nxt  = next_r[0].visits;
        walk_revisit_nxt = next_r[0].revisit;
        walk_visit_nxt   = '0;
        walk_k_nxt       = '0;
      end else if (rec_walks) begin
        walk_active_nxt  = 1'b1;
        walk_base_nxt    = rec_walk.base;
        walk_kmask_nxt   = rec_walk.kmask;
        walk_visits_nxt  = rec_walk.visits;
        walk_revisit_nxt = rec_walk.revisit;
        walk_visit_nxt   = '0;
        walk_k_nxt       = '0;
        if (pick_hint_r) begin
          walk_visit_nxt = VISITS_W'(1);
          walk_k_nxt     = RING_IDX_W'(1) & rec_walk.kmask;
          if (rec_walk.visits == VISITS_W'(1)) begin
            walk_active_nxt = 1'b0;
          end
          if (!rec_walk.revisit) begin
            ring_valid_nxt[rec_walk.base] = 1'b0;
          end
        end
      end
    end

    // retire, registered
    if (retire_r) begin
      live_nxt[retire_burst_r] = 1'b0;
      count_nxt                = count_r - 1'b1;
    end

    // push
    if (desc_push) begin
      live_nxt[push_ptr_r]        = 1'b1;
      started_nxt[push_ptr_r]     = 1'b0;
      pred_nxt[push_ptr_r]        = link_valid;
      succ_valid_nxt[push_ptr_r]  = 1'b0;
      id_tail_nxt[push_ptr_r]     = 1'b1;
      alloc_done_nxt[push_ptr_r]  = desc_lines == '0;
      first_ready_nxt[push_ptr_r] = 1'b0;
      if (link_valid) begin
        succ_valid_nxt[link_idx] = 1'b1;
        id_tail_nxt[link_idx]    = 1'b0;
      end
      count_nxt = count_nxt + 1'b1;
    end

    // The ring RAM is read one cycle ahead at the walker's next position. A slot allocated onto
    // that position in the same cycle is taken from the allocation instead, because the RAM
    // does not return data written in the cycle it is read.
    ring_raddr = walk_base_nxt + walk_k_nxt;
    ring_clash = alloc_any && (wpos_r == ring_raddr);
  end

  tmc_ram_1r1w #(
    .WIDTH($bits(tmc_rob_loc_t)),
    .DEPTH(RING_DEPTH)
  ) u_ring (
    .clk    (clk),
    .i_we   (alloc_any),
    .i_waddr(wpos_r),
    .i_wdata(alloc_loc),
    .i_re   (!ring_clash),
    .i_raddr(ring_raddr),
    .o_rdata(ring_rdata)
  );

  // control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_r         <= '0;
      started_r      <= '0;
      pred_r         <= '0;
      succ_valid_r   <= '0;
      id_tail_r      <= '0;
      alloc_done_r   <= '0;
      first_ready_r  <= '0;
      ring_valid_r   <= '0;
      wpos_r         <= '0;
      ring_ok_r      <= 1'b0;
      alloc_cnt_r    <= '0;
      walk_active_r  <= 1'b0;
      pick_r         <= 1'b0;
      ring_clash_r   <= 1'b0;
      pick_hint_r    <= 1'b0;
      pick_sel_r     <= '0;
      next_count_r   <= '0;
      walk_base_r    <= '0;
      walk_k_r       <= '0;
      walk_kmask_r   <= '0;
      walk_visit_r   <= '0;
      walk_visits_r  <= '0;
      walk_revisit_r <= 1'b0;
      head_r         <= '0;
      tail_r         <= '0;
      retire_r       <= 1'b0;
      retire_burst_r <= '0;
      push_ptr_r     <= '0;
      push_pos_r     <= '0;
      count_r        <= '0;
      desc_ready_r   <= 1'b0;
    end else begin
      live_r         <= live_nxt;
      started_r      <= started_nxt;
      pred_r         <= pred_nxt;
      succ_valid_r   <= succ_valid_nxt;
      id_tail_r      <= id_tail_nxt;
      alloc_done_r   <= alloc_done_nxt;
      first_ready_r  <= first_ready_nxt;
      ring_valid_r   <= ring_valid_nxt;
      wpos_r         <= wpos_nxt;
      ring_ok_r      <= !ring_valid_r[wpos_nxt];
      alloc_cnt_r    <= alloc_cnt_nxt;
      walk_active_r  <= walk_active_nxt;
      pick_r         <= pick;
      ring_clash_r   <= ring_clash;
      pick_hint_r    <= hint_start;
      pick_sel_r     <= pick_idx;
      next_count_r   <= next_count_r + 2'(next_put) - 2'(next_take);
      walk_base_r    <= walk_base_nxt;
      walk_k_r       <= walk_k_nxt;
      walk_kmask_r   <= walk_kmask_nxt;
      walk_visit_r   <= walk_visit_nxt;
      walk_visits_r  <= walk_visits_nxt;
      walk_revisit_r <= walk_revisit_nxt;
      head_r         <= head_nxt;
      tail_r         <= tail_nxt;
      retire_r       <= i_retire;
      retire_burst_r <= i_retire_burst;
      push_ptr_r     <= push_ptr_nxt;
      if (desc_push) begin
        push_pos_r <= push_pos_r + RING_IDX_W'(desc_lines);
      end
      count_r      <= count_nxt;
      desc_ready_r <= count_nxt < CNT_W'(BURSTS);
    end
  end

  // table payload, qualified by the flags above
  always_ff @(posedge clk) begin
    if (desc_push) begin
      id_r[push_ptr_r]      <= i_desc_id;
      err_r[push_ptr_r]     <= desc_err;
      revisit_r[push_ptr_r] <= desc_revisit;
    end
    if (desc_push && link_valid) begin
      succ_r[link_idx] <= push_ptr_r;
    end
    // walker queue, head in entry 0
    if (next_take) begin
      next_r[0] <= next_r[1];
    end
    if (next_put) begin
      next_r[1'(next_count_r-2'(next_take))] <= rec_walk;
    end
    if (ring_clash) begin
      ring_clash_loc_r <= alloc_loc;
    end
  end

  assign o_desc_ready = desc_ready_r;
  assign o_ring_ok    = ring_ok_r;

`ifndef SYNTHESIS
  logic         [          63:0]                 push_seq_r;
  logic         [    BURSTS-1:0][          63:0] seq_r;
  logic         [    BURSTS-1:0]                 oldest_or_later;
  logic         [    BURSTS-1:0]                 newest_or_before;
  tmc_rob_loc_t [RING_DEPTH-1:0]                 ring_loc_r;
  logic         [    BURSTS-1:0][RING_IDX_W-1:0] base_r;

  // first-line positions as predicted at push
  always_ff @(posedge clk) begin
    if (desc_push) begin
      base_r[push_ptr_r] <= push_pos_r;
    end
  end

  a_base_predicted :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_any && (alloc_cnt_r == '0) |-> base_r[afifo_head.burst] == wpos_r)
  else $error("first line allocated away from its predicted ring position");

  // ring contents kept apart from the RAM
  always_ff @(posedge clk) begin
    if (alloc_any) begin
      ring_loc_r[wpos_r] <= alloc_loc;
    end
  end

  a_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_loc_valid |-> walk_loc == ring_loc_r[walk_pos])
  else $error("walker read a stale ring entry");

  // AR order kept apart from the list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_seq_r <= 0;
    end else if (desc_push) begin
      push_seq_r        <= push_seq_r + 1;
      seq_r[push_ptr_r] <= push_seq_r;
    end
  end

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_r != '0) |-> live_r[head_r] && live_r[tail_r] && (&oldest_or_later) &&
      (&newest_or_before))
  else $error("list ends are not the oldest and newest live bursts");

  a_count_live :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_r) == $countones(live_r))
  else $error("burst count does not match the live entries");

  // An entry is reused two cycles after its retire at the earliest, and by then the first-line
  // report of a bypassed line has long arrived.
  for (genvar b = 0; b < NUM_SC; b++) begin : g_first
    a_first_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      i_first_done[b] |->
        live_r[i_first_burst[b]] && !(retire_r && (retire_burst_r == i_first_burst[b])))
    else $error("first line reported for a freed entry");
  end

  a_list_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_r > CNT_W'(1)) |-> live_r[age_next_r[head_r]] &&
      (seq_r[age_next_r[head_r]] > seq_r[head_r]) && (age_prev_r[age_next_r[head_r]] == head_r))
  else $error("list successor of the head is out of order");

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(i_alloc))
  else $error("two allocations for one port in a cycle");

  a_alloc_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_any |-> !afifo_empty)
  else $error("slot allocated with no burst waiting for lines");

  a_alloc_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    afifo_push |-> 32'(aq_count_r) + 32'(aram_pend_r) + 32'(aram_count_r) < BURSTS)
  else $error("allocation order queue overflow");

  a_alloc_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n) aq_count_r <= 2'd2)
  else $error("allocation order head overflow");

  a_bypass_first_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    hint_start |-> ring_valid_r[base_r[hint_sel]] && (ring_loc_r[base_r[hint_sel]] == sel_loc))
  else $error("hinted first line is not the burst's first ring entry");

  a_alloc_ring_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_any |-> !ring_valid_r[wpos_r])
  else $error("allocation onto a live ring position");

  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> !live_r[push_ptr_r])
  else $error("descriptor pushed onto a live entry");

  a_desc_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_push && !desc_err |->
      (i_desc.nlines == (desc_wrap ? BLINES_W'((desc_wrap_lines > 4'd1) ? desc_wrap_lines : 4'd1)
                                   : BLINES_W'(desc_incr_visits))))
  else $error("descriptor line count does not match its address range");

  a_no_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_push && !desc_err |-> (i_desc.burst inside {AXI_BURST_INCR, AXI_BURST_WRAP}))
  else $error("FIXED or reserved burst without an error response");

  a_read_or_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_rd_req && walk_hint))
  else $error("line both present and hinted");

  a_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_retire |-> live_r[i_retire_burst] && started_r[i_retire_burst])
  else $error("retired burst was not started");

  a_pick_oldest_or_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid |-> alloc_done_r[sel] || (sel == head_r))
  else $error("partly allocated burst picked while not the oldest");

  c_pick_partial :
  cover property (@(posedge clk) disable iff (!rst_n) sel_valid && !alloc_done_r[sel]);

  c_pick_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) hint_start);

  c_walk_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) walk_bypass);

  c_revisit :
  cover property (@(posedge clk) disable iff (!rst_n) walk_fire && !walk_free);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) !ring_ok_r && !afifo_empty);

  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) i_desc_valid && !desc_ready_r);

  // per-ID order: no older burst of the same ID is still waiting when one is picked
  for (genvar e = 0; e < BURSTS; e++) begin : g_order
    a_id_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid && live_r[e] && !started_r[e] && (id_r[e] == id_r[sel]) |-> seq_r[e] >= seq_r[sel])
    else $error("burst picked ahead of an older burst of its ID");

    assign oldest_or_later[e]  = !live_r[e] || (seq_r[e] >= seq_r[head_r]);
    assign newest_or_before[e] = !live_r[e] || (seq_r[e] <= seq_r[tail_r]);
  end
`endif

endmodule
