// One reorder-buffer bank: the line RAM of a subchannel with its free slots, per-port quota
// counts and slot owners. The write port takes a DRAM return whenever one arrives, and otherwise
// drains the forward buffer or takes an error completion. Returns are hinted one cycle ahead, so
// the forward buffer, which sits in a RAM of its own, is read one cycle before its line is
// written, and the error-completion ready is registered.
module tmc_rob_bank
  import tmc_pkg::*;
  import tmc_rob_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,
  // slot offer and allocation
  output logic                                         o_slot_avail,
  output logic          [ROB_IDX_W-1:0]                o_slot,
  output logic          [NUM_PORTS-1:0]                o_quota_ok,
  input  logic                                         i_alloc,
  input  tmc_rob_meta_t                                i_alloc_meta,
  // slots released by the ports
  input  logic          [NUM_PORTS-1:0]                i_free,
  input  logic          [NUM_PORTS-1:0][ROB_IDX_W-1:0] i_free_slot,
  // DRAM returns
  input  logic                                         i_hint_valid,
  input  logic          [ROB_IDX_W-1:0]                i_hint_slot,
  output tmc_rob_meta_t                                o_hint_meta,
  input  logic                                         i_ret_valid,
  input  logic          [ROB_IDX_W-1:0]                i_ret_slot,
  input  logic          [   LINE_W-1:0]                i_ret_data,
  input  logic                                         i_ret_err,
  // forwarded lines
  input  logic                                         i_fwd_valid,
  input  logic          [ROB_IDX_W-1:0]                i_fwd_slot,
  input  logic          [   LINE_W-1:0]                i_fwd_data,
  output logic                                         o_fwd_credit,
  // error completions
  input  logic                                         i_err_valid,
  input  logic          [ROB_IDX_W-1:0]                i_err_slot,
  output logic                                         o_err_ready,
  // line writes, reported one cycle late, and state towards the ports
  output logic                                         o_wr_valid,
  output tmc_rob_meta_t                                o_wr_meta,
  output logic          [ROB_DEPTH-1:0]                o_present,
  // read port
  input  logic                                         i_rd_valid,
  input  logic          [ROB_IDX_W-1:0]                i_rd_slot,
  output logic          [   LINE_W-1:0]                o_rd_data,
  output logic                                         o_rd_err
);

  localparam int FWD_W = ROB_IDX_W + LINE_W;
  localparam int FCNT_W = $clog2(FWD_DEPTH + 1);
  localparam int FPTR_W = $clog2(FWD_DEPTH);

  // slots
  logic          [ROB_DEPTH-1:0]              free_r;
  logic          [ROB_DEPTH-1:0]              free_nxt;
  logic                                       offer_valid_r;
  logic          [ROB_IDX_W-1:0]              offer_slot_r;
  logic                                       offer_take;
  logic          [ROB_IDX_W-1:0]              offer_first;
  logic          [ROB_DEPTH-1:0]              present_r;
  logic          [ROB_DEPTH-1:0]              present_nxt;
  logic          [ROB_DEPTH-1:0]              err_r;
  tmc_rob_meta_t [ROB_DEPTH-1:0]              meta_r;
  logic          [NUM_PORTS-1:0][QUOTA_W-1:0] held_r;
  logic          [NUM_PORTS-1:0][QUOTA_W-1:0] held_nxt;
  logic          [NUM_PORTS-1:0]              quota_ok_r;

  // write port
  logic                                       ret_due_r;
  logic                                       err_ready_r;
  logic                                       fwd_credit_r;
  logic                                       fwd_push;
  logic                                       fwd_read;
  logic                                       fwd_pop_r;
  logic          [   FPTR_W-1:0]              fwd_rd_r;
  logic          [   FPTR_W-1:0]              fwd_wr_r;
  logic          [   FCNT_W-1:0]              fwd_count_r;
  logic          [   FCNT_W-1:0]              fwd_count_nxt;
  logic          [    FWD_W-1:0]              fwd_head;
  logic                                       fwd_direct;
  logic                                       err_take;
  logic                                       wr_valid;
  logic          [ROB_IDX_W-1:0]              wr_slot;
  logic          [   LINE_W-1:0]              wr_data;
  logic                                       wr_err;
  logic                                       wr_valid_r;

  // read port, whose error flag is looked up in the data cycle
  logic          [ROB_IDX_W-1:0]              rd_slot_r;

  // free slot offer
  always_comb begin
    offer_take  = !offer_valid_r || i_alloc;
    offer_first = '0;
    for (int s = ROB_DEPTH - 1; s >= 0; s--) begin
      if (free_r[s]) begin
        offer_first = ROB_IDX_W'(s);
      end
    end

    free_nxt = free_r;
    if (offer_take && (|free_r)) begin
      free_nxt[offer_first] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_free[p]) begin
        free_nxt[i_free_slot[p]] = 1'b1;
      end
    end
  end

  // quota per port, counting this cycle's allocation and releases
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_nxt[p] = held_r[p] + QUOTA_W'(i_alloc && (i_alloc_meta.port == PORT_W'(p))) -
        QUOTA_W'(i_free[p]);
    end
  end

  // write port select
  always_comb begin
    fwd_direct = 1'b0;
    err_take   = 1'b0;
    wr_valid   = 1'b0;
    wr_slot    = i_ret_slot;
    wr_data    = i_ret_data;
    wr_err     = i_ret_err;
    if (i_ret_valid) begin
      wr_valid = 1'b1;
    end else if (fwd_pop_r) begin
      wr_valid = 1'b1;
      wr_slot  = fwd_head[FWD_W-1:LINE_W];
      wr_data  = fwd_head[LINE_W-1:0];
      wr_err   = 1'b0;
    end else if (i_err_valid && err_ready_r) begin
      wr_valid = 1'b1;
      err_take = 1'b1;
      wr_slot  = i_err_slot;
      wr_data  = '0;
      wr_err   = 1'b1;
    end else if (i_fwd_valid) begin
      wr_valid   = 1'b1;
      fwd_direct = 1'b1;
      wr_slot    = i_fwd_slot;
      wr_data    = i_fwd_data;
      wr_err     = 1'b0;
    end

    // the head is read in the cycle before a cycle with no return
    fwd_push      = i_fwd_valid && !fwd_direct;
    fwd_read      = !i_hint_valid && (fwd_count_r != '0);
    fwd_count_nxt = fwd_count_r + FCNT_W'(fwd_push) - FCNT_W'(fwd_read);
  end

  tmc_ram_1r1w #(
    .WIDTH(FWD_W),
    .DEPTH(FWD_DEPTH)
  ) u_fwd_buf (
    .clk    (clk),
    .i_we   (fwd_push),
    .i_waddr(fwd_wr_r),
    .i_wdata({i_fwd_slot, i_fwd_data}),
    .i_re   (fwd_read),
    .i_raddr(fwd_rd_r),
    .o_rdata(fwd_head)
  );

  // A bypassed line can be sent and released in the cycle it is written, so the release wins.
  always_comb begin
    present_nxt = present_r;
    if (wr_valid) begin
      present_nxt[wr_slot] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_free[p]) begin
        present_nxt[i_free_slot[p]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_r        <= '1;
      offer_valid_r <= 1'b0;
      offer_slot_r  <= '0;
      present_r     <= '0;
      held_r        <= '0;
      quota_ok_r    <= '0;
      ret_due_r     <= 1'b0;
      err_ready_r   <= 1'b0;
      fwd_credit_r  <= 1'b0;
      fwd_pop_r     <= 1'b0;
      fwd_rd_r      <= '0;
      fwd_wr_r      <= '0;
      fwd_count_r   <= '0;
      wr_valid_r    <= 1'b0;
    end else begin
      free_r <= free_nxt;
      if (offer_take) begin
        offer_valid_r <= |free_r;
        offer_slot_r  <= offer_first;
      end
      present_r <= present_nxt;
      held_r    <= held_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        quota_ok_r[p] <= held_nxt[p] < QUOTA_W'(ROB_QUOTA);
      end
      ret_due_r    <= i_hint_valid;
      err_ready_r  <= !i_hint_valid && !fwd_read && (fwd_count_nxt == '0);
      fwd_credit_r <= fwd_pop_r || fwd_direct;
      fwd_pop_r    <= fwd_read;
      fwd_count_r  <= fwd_count_nxt;
      wr_valid_r   <= wr_valid;
      if (fwd_push) begin
        fwd_wr_r <= fwd_wr_r + 1'b1;
      end
      if (fwd_read) begin
        fwd_rd_r <= fwd_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      err_r[wr_slot] <= wr_err;
    end
    if (i_alloc) begin
      meta_r[offer_slot_r] <= i_alloc_meta;
    end
    if (i_rd_valid) begin
      rd_slot_r <= i_rd_slot;
    end
  end

  // Slot owners for the ports' first-line events. The hint needs its owner in the same cycle
  // and reads the flop copy, while a write looks its owner up here and reports it a cycle later.
  tmc_ram_1r1w #(
    .WIDTH($bits(tmc_rob_meta_t)),
    .DEPTH(ROB_DEPTH)
  ) u_owner (
    .clk    (clk),
    .i_we   (i_alloc),
    .i_waddr(offer_slot_r),
    .i_wdata(i_alloc_meta),
    .i_re   (wr_valid),
    .i_raddr(wr_slot),
    .o_rdata(o_wr_meta)
  );

  tmc_ram_1r1w #(
    .WIDTH(LINE_W),
    .DEPTH(ROB_DEPTH)
  ) u_ram (
    .clk    (clk),
    .i_we   (wr_valid),
    .i_waddr(wr_slot),
    .i_wdata(wr_data),
    .i_re   (i_rd_valid),
    .i_raddr(i_rd_slot),
    .o_rdata(o_rd_data)
  );

  assign o_slot_avail = offer_valid_r;
  assign o_slot       = offer_slot_r;
  assign o_quota_ok   = quota_ok_r;
  assign o_hint_meta  = meta_r[i_hint_slot];
  assign o_fwd_credit = fwd_credit_r;
  assign o_err_ready  = err_ready_r;
  assign o_wr_valid   = wr_valid_r;
  assign o_present    = present_r;
  assign o_rd_err     = err_r[rd_slot_r];

`ifndef SYNTHESIS
  logic [ROB_DEPTH-1:0] owned_r;
  logic [ROB_DEPTH-1:0] owned_nxt;

  // slots held by a port, kept apart from the design's own free list
  always_comb begin
    owned_nxt = owned_r;
    if (i_alloc) begin
      owned_nxt[offer_slot_r] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_free[p]) begin
        owned_nxt[i_free_slot[p]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_r <= '0;
    end else begin
      owned_r <= owned_nxt;
    end
  end

  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n) i_alloc |-> offer_valid_r)
  else $error("allocation without an offered slot");

  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_alloc |-> !owned_r[offer_slot_r] && !free_r[offer_slot_r])
  else $error("slot allocated twice");

  a_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_alloc |-> held_r[i_alloc_meta.port] < QUOTA_W'(ROB_QUOTA))
  else $error("port quota exceeded");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_no_double_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      i_free[p] |-> owned_r[i_free_slot[p]] && (meta_r[i_free_slot[p]].port == PORT_W'(p)))
    else $error("slot freed twice or by another port");

    a_held_limit :
    assert property (@(posedge clk) disable iff (!rst_n) held_r[p] <= QUOTA_W'(ROB_QUOTA))
    else $error("port holds more than its quota");

    for (genvar q = p + 1; q < NUM_PORTS; q++) begin : g_pair
      a_free_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        i_free[p] && i_free[q] |-> i_free_slot[p] != i_free_slot[q])
      else $error("one slot freed by two ports");
    end
  end

  a_hint_then_ret :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_hint_valid |=> i_ret_valid && (i_ret_slot == $past(
    i_hint_slot
  )))
  else $error("return does not follow its hint");

  a_ret_hinted :
  assert property (@(posedge clk) disable iff (!rst_n) i_ret_valid |-> ret_due_r)
  else $error("return without a hint");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> owned_r[wr_slot] && !present_r[wr_slot])
  else $error("line written to a slot that is free or already filled");

  a_err_taken :
  assert property (@(posedge clk) disable iff (!rst_n) i_err_valid && o_err_ready |-> err_take)
  else $error("error completion accepted but not written");

  c_fwd_direct :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_direct);

  c_fwd_full :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_count_r == FCNT_W'(FWD_DEPTH));

  a_fwd_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_pop_r |-> !i_ret_valid)
  else $error("buffered forward met a return at the write port");

  c_err_behind_return :
  cover property (@(posedge clk) disable iff (!rst_n) i_err_valid && i_ret_valid);

  c_quota_full :
  cover property (@(posedge clk) disable iff (!rst_n) quota_ok_r != '1);

  c_bank_full :
  cover property (@(posedge clk) disable iff (!rst_n) !offer_valid_r);

  a_fwd_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_push |-> fwd_count_r < FCNT_W'(FWD_DEPTH))
  else $error("forward buffer overflow");

  a_read_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_rd_valid |-> present_r[i_rd_slot] && !(wr_valid && (wr_slot == i_rd_slot)))
  else $error("read of a line that is not present");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
    owned_r
  ) + $countones(
    free_r
  ) + 32'(offer_valid_r) == ROB_DEPTH)
  else $error("slot lost or duplicated");
`endif

endmodule
