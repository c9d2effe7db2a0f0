// Stage 2 of the read queue: class select, age matrix and the fields of the two candidates
//
// The queue and its pick together are over the size of a layout target, so the pick is a
// module of its own. It takes the registered stage 1 bits and the entry fields and picks the
// oldest entry of the highest non-empty class, one for the column slot and one for the row
// slot.
module tmc_sched_rq_pick
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
(
  input  logic                                        clk,
  input  logic                                        rst_n,
  // an insert makes its entry the youngest
  input  logic                                        i_alloc_valid,
  input  logic          [ RQ_DEPTH-1:0]               i_alloc_onehot,
  // candidates and their classes
  input  logic          [ RQ_DEPTH-1:0]               i_col_base,
  input  logic          [ RQ_DEPTH-1:0]               i_row_base,
  input  logic          [ RQ_DEPTH-1:0]               i_aged,
  input  logic          [ RQ_DEPTH-1:0]               i_qos_high,
  input  logic          [ RQ_DEPTH-1:0]               i_same_bg,
  input  logic          [ RQ_DEPTH-1:0]               i_row_same_bg,
  // entry fields
  input  logic          [ RQ_DEPTH-1:0]               i_tied,
  input  logic          [ RQ_DEPTH-1:0]               i_scrub,
  input  tmc_daddr_t                                  i_addr        [RQ_DEPTH],
  input  logic          [   PORT_W-1:0]               i_port        [RQ_DEPTH],
  input  logic          [ROB_IDX_W-1:0]               i_slot        [RQ_DEPTH],
  input  logic          [ WQ_IDX_W-1:0]               i_tie         [RQ_DEPTH],
  // candidates, and the entries picked for them
  output tmc_col_cand_t                               o_col,
  output tmc_row_cand_t                               o_row,
  output logic          [          1:0][RQ_DEPTH-1:0] o_pick
);

  logic       [1:0][RQ_DEPTH-1:0] pick_req;
  logic       [1:0][RQ_DEPTH-1:0] pick_oh;
  tmc_class_e                     row_prio;

  // class select, then the oldest of that class
  always_comb begin
    if (|(i_col_base & i_aged)) begin
      pick_req[0] = i_col_base & i_aged;
    end else if (|(i_col_base & i_qos_high)) begin
      pick_req[0] = i_col_base & i_qos_high;
    end else if (|(i_col_base & ~i_same_bg)) begin
      pick_req[0] = i_col_base & ~i_same_bg;
    end else begin
      pick_req[0] = i_col_base;
    end

    if (|(i_row_base & i_aged)) begin
      pick_req[1] = i_row_base & i_aged;
      row_prio    = CLASS_AGED;
    end else if (|(i_row_base & i_qos_high)) begin
      pick_req[1] = i_row_base & i_qos_high;
      row_prio    = CLASS_QOS;
    end else if (|(i_row_base & ~i_row_same_bg)) begin
      pick_req[1] = i_row_base & ~i_row_same_bg;
      row_prio    = CLASS_NORM;
    end else begin
      pick_req[1] = i_row_base;
      row_prio    = |i_row_base ? CLASS_NORM : CLASS_NONE;
    end
  end

  tmc_age_matrix #(
    .N      (RQ_DEPTH),
    .NUM_REQ(2)
  ) u_age (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_alloc_valid (i_alloc_valid),
    .i_alloc_onehot(i_alloc_onehot),
    .i_req         (pick_req),
    .o_oldest      (pick_oh)
  );

  assign o_pick = pick_oh;

  // field select of the picked entries
  always_comb begin
    logic                       tied;
    logic       [ RQ_IDX_W-1:0] idx;
    tmc_daddr_t                 addr;
    logic       [ROB_IDX_W-1:0] slot;
    logic       [ WQ_IDX_W-1:0] tie;
    tied = |(pick_oh[0] & i_tied);
    idx  = '0;
    addr = '0;
    slot = '0;
    tie  = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      idx |= pick_oh[0][e] ? RQ_IDX_W'(e) : '0;
      addr |= pick_oh[0][e] ? i_addr[e] : '0;
      slot |= pick_oh[0][e] ? i_slot[e] : '0;
      tie |= pick_oh[0][e] ? i_tie[e] : '0;
    end
    o_col       = '0;
    o_col.valid = |pick_oh[0];
    o_col.kind  = tied ? COL_FWD : COL_RD;
    o_col.idx   = idx;
    o_col.addr  = addr;
    o_col.slot  = slot;
    o_col.tie   = tie;
    o_col.aged  = |(pick_oh[0] & i_aged);
    o_col.scrub = |(pick_oh[0] & i_scrub);
  end

  // The row candidate needs no column address.
  always_comb begin
    logic       [RQ_IDX_W-1:0] idx;
    tmc_daddr_t                addr;
    logic       [  PORT_W-1:0] port;
    idx  = '0;
    addr = '0;
    port = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      idx |= pick_oh[1][e] ? RQ_IDX_W'(e) : '0;
      addr |= pick_oh[1][e] ? i_addr[e] : '0;
      port |= pick_oh[1][e] ? i_port[e] : '0;
    end
    o_row          = '0;
    o_row.valid    = |pick_oh[1];
    o_row.idx      = idx;
    o_row.addr     = addr;
    o_row.addr.col = '0;
    o_row.port     = port;
    o_row.scrub    = |(pick_oh[1] & i_scrub);
    o_row.prio     = row_prio;
  end

`ifndef SYNTHESIS
  a_pick_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_oh[0] & ~i_col_base) == '0 && (pick_oh[1] & ~i_row_base) == '0)
  else $error("stage 2 picked a read entry that is not a candidate");
`endif

endmodule
