// Write data buffer: 32 lines in register-file macros, byte masks and poison bits in flops
//
// An allocation writes its whole line into the RAM. A merge or an RMW fill goes into an op slot,
// which reads the old line in a free read cycle and writes the combined line back in the next.
// An entry has at most one slot, which a later fill joins even in its write-back cycle, and a
// read of the entry takes the slot's bytes through a bypass.
module tmc_wbuf
  import tmc_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  // insert or merge
  input  logic                 i_ins_valid,
  input  logic [ WQ_IDX_W-1:0] i_ins_idx,
  input  logic                 i_ins_merge,
  input  logic [   LINE_W-1:0] i_ins_data,
  input  logic [   MASK_W-1:0] i_ins_mask,
  // RMW fill of the bytes not written
  input  logic                 i_fill_valid,
  input  logic [ WQ_IDX_W-1:0] i_fill_idx,
  input  logic [   LINE_W-1:0] i_fill_data,
  input  logic                 i_fill_poison,
  // issue and forward read, data two cycles later
  input  logic                 i_rd_valid,
  input  logic [ WQ_IDX_W-1:0] i_rd_idx,
  input  logic                 i_rd_fwd,
  input  logic [ROB_IDX_W-1:0] i_rd_slot,
  output logic                 o_rd_valid,
  output logic                 o_rd_fwd,
  output logic [ROB_IDX_W-1:0] o_rd_slot,
  output logic [   LINE_W-1:0] o_rd_data,
  output logic                 o_rd_poison,
  // entries whose byte mask is complete
  output logic [ WQ_DEPTH-1:0] o_full,
  // no insert, or no WR or forward read, may start while asserted
  output logic                 o_ins_hold,
  output logic                 o_rd_hold
);

  localparam int NUM_OPS = 5;
  localparam int OP_IDX_W = $clog2(NUM_OPS);
  // Inserts wait while any slot is busy, and reads while two are. The cycle before the read
  // hold can bring a merge and a fill, and three more fills can arrive before the first
  // write-back under that hold frees a slot, hence five slots.
  localparam logic [NUM_OPS-1:0] INS_SLOT = NUM_OPS'(1);

  // byte masks, poison and full flags
  logic [  WQ_DEPTH-1:0][    MASK_W-1:0]      mask_r;
  logic [  WQ_DEPTH-1:0][    MASK_W-1:0]      mask_nxt;
  logic [  WQ_DEPTH-1:0]                      poison_r;
  logic [  WQ_DEPTH-1:0]                      full_r;
  logic [  WQ_DEPTH-1:0]                      ins_hit;
  logic [  WQ_DEPTH-1:0]                      fill_hit;

  // op slots
  logic [   NUM_OPS-1:0]                      op_valid_r;
  logic [   NUM_OPS-1:0][  WQ_IDX_W-1:0]      op_idx_r;
  logic [   NUM_OPS-1:0][    MASK_W-1:0]      op_mask_r;
  logic [   NUM_OPS-1:0][LINE_BYTES-1:0][7:0] op_data_r;
  logic [   NUM_OPS-1:0]                      op_valid_nxt;

  logic                                       ins_merge;
  logic                                       ins_alloc;
  logic [    MASK_W-1:0]                      fill_bytes;
  logic [   NUM_OPS-1:0]                      fill_match;
  logic                                       fill_new;
  logic                                       fill_shared;
  logic [   NUM_OPS-1:0]                      free_high;
  logic [   NUM_OPS-1:0]                      fill_take;
  logic [   NUM_OPS-1:0]                      op_new;
  logic [   NUM_OPS-1:0]                      op_release;
  logic [   NUM_OPS-1:0]                      dying;

  // read port and write-back
  logic                                       req_valid_r;
  logic [  WQ_IDX_W-1:0]                      req_idx_r;
  logic                                       req_fwd_r;
  logic [ ROB_IDX_W-1:0]                      req_slot_r;
  logic [   NUM_OPS-1:0]                      rmw_r;
  logic [  OP_IDX_W-1:0]                      turn_r;
  logic [   NUM_OPS-1:0]                      rmw_cand;
  logic [   NUM_OPS-1:0]                      rmw_pick;
  logic                                       rmw_go;
  logic [   NUM_OPS-1:0]                      wb_op;
  logic                                       wb_go;
  logic [  WQ_IDX_W-1:0]                      wb_idx;
  logic [   NUM_OPS-1:0]                      sel_op;
  logic [    MASK_W-1:0]                      sel_mask;
  logic [LINE_BYTES-1:0][           7:0]      sel_data;
  logic [LINE_BYTES-1:0][           7:0]      sel_line;
  logic                                       fill_join;
  logic [LINE_BYTES-1:0][           7:0]      wb_line;
  logic [   NUM_OPS-1:0]                      req_op;
  logic [   NUM_OPS-1:0]                      out_op_r;

  logic                                       ram_we;
  logic [  WQ_IDX_W-1:0]                      ram_waddr;
  logic [    LINE_W-1:0]                      ram_wdata;
  logic                                       ram_re;
  logic [  WQ_IDX_W-1:0]                      ram_raddr;
  logic [LINE_BYTES-1:0][           7:0]      ram_rdata;

  logic [LINE_BYTES-1:0][           7:0]      ins_bytes;
  logic [LINE_BYTES-1:0][           7:0]      fill_data_bytes;

  assign ins_merge       = i_ins_valid && i_ins_merge;
  assign ins_alloc       = i_ins_valid && !i_ins_merge;
  assign ins_bytes       = i_ins_data;
  assign fill_data_bytes = i_fill_data;

  // masks
  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      ins_hit[e] = i_ins_valid && i_ins_idx == WQ_IDX_W'(e);
      fill_hit[e] = i_fill_valid && i_fill_idx == WQ_IDX_W'(e);
      // an allocation drops the old mask, a merge adds to it and a fill completes it
      mask_nxt[e] = {MASK_W{fill_hit[e]}} | (ins_hit[e] ? i_ins_mask : '0) |
        (ins_hit[e] && !i_ins_merge ? '0 : mask_r[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_r <= '0;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // A fill takes the bytes still clear before this cycle, and an insert of the same cycle wins.
  always_comb begin
    logic [MASK_W-1:0] old_mask;
    old_mask = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      old_mask |= fill_hit[e] ? mask_r[e] : '0;
    end
    fill_bytes = ~old_mask;
  end

  // poison and full flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_r <= '0;
      full_r   <= '0;
    end else begin
      for (int e = 0; e < WQ_DEPTH; e++) begin
        // A whole-line write replaces every poisoned byte, and a fill that finds the mask
        // already complete writes no byte, so neither may leave the entry poisoned.
        if (ins_hit[e] && (!i_ins_merge || (&i_ins_mask))) begin
          poison_r[e] <= 1'b0;
        end else if (fill_hit[e]) begin
          poison_r[e] <= i_fill_poison && !full_r[e];
        end
        full_r[e] <= &mask_nxt[e];
      end
    end
  end

  assign o_full = full_r;

  // slot lookup
  always_comb begin
    for (int s = 0; s < NUM_OPS; s++) begin
      fill_match[s] = op_valid_r[s] && op_idx_r[s] == i_fill_idx;
      req_op[s]     = op_valid_r[s] && op_idx_r[s] == req_idx_r;
    end
  end

  // An insert comes only while every slot is free, so a merge always takes slot 0. A fill joins
  // the slot of its entry, shares slot 0 with a merge of its entry, or takes the highest free
  // slot.
  assign fill_shared = ins_merge && i_fill_valid && i_fill_idx == i_ins_idx;
  assign fill_new    = i_fill_valid && !(|fill_match) && !fill_shared;

  always_comb begin
    free_high = '0;
    for (int s = 0; s < NUM_OPS; s++) begin
      if (!op_valid_r[s]) begin
        free_high    = '0;
        free_high[s] = 1'b1;
      end
    end
  end

  assign op_new = (ins_merge ? INS_SLOT : '0) | (fill_new ? free_high : '0);
  assign fill_take = (fill_new ? free_high : '0) | (fill_shared ? INS_SLOT : '0) |
    (i_fill_valid ? fill_match : '0);

  // A WR issue read that took its entry's slot through the bypass ends that slot, because the
  // entry is freed next and its next allocation must not meet an old write-back.
  always_comb begin
    for (int s = 0; s < NUM_OPS; s++) begin
      dying[s] = o_rd_valid && !o_rd_fwd && out_op_r[s];
    end
  end

  assign op_release   = (wb_go ? wb_op : '0) | dying;
  assign op_valid_nxt = (op_valid_r & ~op_release) | op_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_r <= '0;
    end else begin
      op_valid_r <= op_valid_nxt;
    end
  end

  // slot 0 takes merges and fills, the others fills only
  for (genvar s = 0; s < NUM_OPS; s++) begin : g_op
    logic [LINE_BYTES-1:0] take_ins;
    logic [LINE_BYTES-1:0] take_fill;

    assign take_ins  = INS_SLOT[s] && ins_merge ? i_ins_mask : '0;
    assign take_fill = fill_take[s] ? fill_bytes & ~take_ins : '0;

    always_ff @(posedge clk) begin
      if (op_new[s]) begin
        op_idx_r[s] <= INS_SLOT[s] && ins_merge ? i_ins_idx : i_fill_idx;
      end
      op_mask_r[s] <= (op_new[s] ? '0 : op_mask_r[s]) | take_ins | take_fill;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (take_ins[b]) begin
          op_data_r[s][b] <= ins_bytes[b];
        end else if (take_fill[b]) begin
          op_data_r[s][b] <= fill_data_bytes[b];
        end
      end
    end
  end

  assign o_ins_hold = |op_valid_r;
  assign o_rd_hold  = $countones(op_valid_r) > 1;

  // read request stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (i_rd_valid) begin
      req_idx_r  <= i_rd_idx;
      req_fwd_r  <= i_rd_fwd;
      req_slot_r <= i_rd_slot;
    end
  end

  // RMW read: a free read cycle goes to the next slot in turn that is not writing back
  assign rmw_cand = op_valid_r & ~rmw_r & ~dying;

  always_comb begin
    logic [NUM_OPS-1:0] upper;
    upper    = rmw_cand & ~((NUM_OPS'(1) << turn_r) - NUM_OPS'(1));
    rmw_pick = '0;
    for (int s = NUM_OPS - 1; s >= 0; s--) begin
      if (upper == '0 ? rmw_cand[s] : upper[s]) begin
        rmw_pick    = '0;
        rmw_pick[s] = 1'b1;
      end
    end
  end

  assign rmw_go = !req_valid_r && |rmw_cand;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rmw_r  <= '0;
      turn_r <= '0;
    end else begin
      rmw_r <= rmw_go ? rmw_pick : '0;
      if (rmw_go) begin
        for (int s = 0; s < NUM_OPS; s++) begin
          if (rmw_pick[s]) begin
            turn_r <= s == NUM_OPS - 1 ? '0 : OP_IDX_W'(s + 1);
          end
        end
      end
    end
  end

  assign ram_re = req_valid_r || rmw_go;

  always_comb begin
    ram_raddr = req_idx_r;
    if (!req_valid_r) begin
      for (int s = 0; s < NUM_OPS; s++) begin
        if (rmw_pick[s]) begin
          ram_raddr = op_idx_r[s];
        end
      end
    end
  end

  // One select serves the write-back and the read data. A cycle that delivers read data used
  // the read port for it in the previous cycle, so it has no write-back.
  assign wb_op  = rmw_r & op_valid_r;
  assign sel_op = wb_op | (o_rd_valid ? out_op_r : '0);

  always_comb begin
    wb_idx   = '0;
    sel_mask = '0;
    sel_data = '0;
    for (int s = 0; s < NUM_OPS; s++) begin
      wb_idx |= wb_op[s] ? op_idx_r[s] : '0;
      sel_mask |= sel_op[s] ? op_mask_r[s] : '0;
      sel_data |= sel_op[s] ? op_data_r[s] : '0;
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      sel_line[b] = sel_mask[b] ? sel_data[b] : ram_rdata[b];
    end
  end

  // A read of the same entry in this cycle would see the old line, so the slot keeps its bytes
  // and reads again later. A fill of this cycle joins the write-back of its slot.
  assign wb_go     = |wb_op && !(req_valid_r && req_idx_r == wb_idx);
  assign fill_join = i_fill_valid && |(fill_match & wb_op);

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (fill_join && fill_bytes[b]) begin
        wb_line[b] = fill_data_bytes[b];
      end else begin
        wb_line[b] = sel_line[b];
      end
    end
  end

  assign ram_we    = ins_alloc || wb_go;
  assign ram_waddr = ins_alloc ? i_ins_idx : wb_idx;
  assign ram_wdata = ins_alloc ? i_ins_data : wb_line;

  tmc_ram_1r1w #(
    .WIDTH(LINE_W),
    .DEPTH(WQ_DEPTH)
  ) u_ram (
    .clk    (clk),
    .i_we   (ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata),
    .i_re   (ram_re),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata)
  );

  // Read data stage: the slot of the entry, if any, lies over the RAM line. The slot is chosen
  // with the RAM read, so a merge that lands then stays out and the line is that of the
  // request cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_rd_valid <= 1'b0;
    end else begin
      o_rd_valid <= req_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_r) begin
      o_rd_fwd    <= req_fwd_r;
      o_rd_slot   <= req_slot_r;
      o_rd_poison <= poison_r[req_idx_r];
      out_op_r    <= req_op;
    end
  end

  assign o_rd_data = sel_line;

`ifndef SYNTHESIS
  a_no_fill_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_ins_valid && !i_ins_merge && i_fill_valid && i_ins_idx == i_fill_idx))
  else $error("fill into an entry allocated in the same cycle");

  a_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_valid |-> full_r[i_rd_idx])
  else $error("write buffer read of an incomplete line");

  a_one_select :
  assert property (@(posedge clk) disable iff (!rst_n) !(|wb_op && o_rd_valid))
  else $error("write-back in a cycle that delivers read data");

  a_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n) o_ins_hold |-> !i_ins_valid)
  else $error("insert while the write buffer holds");

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) o_rd_hold |-> !i_rd_valid)
  else $error("write-buffer read while the write buffer holds");

  // The insert hold keeps allocations away from every write-back.
  a_write_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n) |wb_op |-> !ins_alloc)
  else $error("write-back beside an allocation");

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_new |-> |(~op_valid_r & ~(ins_merge ? INS_SLOT : '0)))
  else $error("write buffer op slots overflow");

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
    fill_match
  ) <= 1 && $countones(
    req_op
  ) <= 1)
  else $error("two op slots hold one entry");
`endif

endmodule
