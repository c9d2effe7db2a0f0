// Stage 2 of the read queue: class select, age matrix and the fields of the candidates
//
// The queue and its pick together are over the size of a layout target, so the pick is a
// module of its own. For each slot it picks the oldest entry of the highest non-empty class,
// and beside it the same for each half of the bank groups, all from one age matrix. The
// overall winner lies in one half and is that half's winner, so the first candidate is that
// half's winner and the second is the other half's, and no pick waits for another.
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
  // first and second candidates, and the entries picked for each slot
  output tmc_col_cand_t [ NUM_CAND-1:0]               o_col,
  output tmc_row_cand_t [ NUM_CAND-1:0]               o_row,
  output logic          [          1:0][RQ_DEPTH-1:0] o_pick
);

  // requests of the age matrix: each slot overall, then each slot per half
  localparam int REQ_COL = 0;
  localparam int REQ_ROW = 1;
  localparam int REQ_HALF = 2;

  logic          [RQ_DEPTH-1:0]               upper;
  logic          [         5:0][RQ_DEPTH-1:0] pick_req;
  logic          [         5:0][RQ_DEPTH-1:0] pick_oh;
  tmc_class_e    [         1:0]               row_prio;
  tmc_class_e                                 row_prio_all;
  logic                                       col_upper_first;
  logic                                       row_upper_first;
  tmc_col_cand_t [         1:0]               col_half;
  tmc_row_cand_t [         1:0]               row_half;

  for (genvar e = 0; e < RQ_DEPTH; e++) begin : g_half
    assign upper[e] = i_addr[e].bg[HALF_BIT];
  end

  always_comb begin
    pick_req[REQ_COL] = class_select(i_col_base, i_aged, i_qos_high, i_same_bg);
    pick_req[REQ_ROW] = class_select(i_row_base, i_aged, i_qos_high, i_row_same_bg);
    for (int h = 0; h < 2; h++) begin
      logic [RQ_DEPTH-1:0] half;
      half = h == 1 ? upper : ~upper;
      pick_req[REQ_HALF+2*h+REQ_COL] =
        class_select(i_col_base & half, i_aged, i_qos_high, i_same_bg);
      pick_req[REQ_HALF+2*h+REQ_ROW] =
        class_select(i_row_base & half, i_aged, i_qos_high, i_row_same_bg);
      row_prio[h] = class_of(i_row_base & half, i_aged, i_qos_high);
    end
    row_prio_all = class_of(i_row_base, i_aged, i_qos_high);
  end

  tmc_age_matrix #(
    .N      (RQ_DEPTH),
    .NUM_REQ(6)
  ) u_age (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_alloc_valid (i_alloc_valid),
    .i_alloc_onehot(i_alloc_onehot),
    .i_req         (pick_req),
    .o_oldest      (pick_oh)
  );

  assign o_pick[0] = pick_oh[REQ_HALF+REQ_COL] | pick_oh[REQ_HALF+2+REQ_COL];
  assign o_pick[1] = pick_oh[REQ_HALF+REQ_ROW] | pick_oh[REQ_HALF+2+REQ_ROW];

  // field select of each half's winners
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic       [ RQ_DEPTH-1:0] col_oh;
      logic       [ RQ_DEPTH-1:0] row_oh;
      logic       [ RQ_IDX_W-1:0] col_idx;
      logic       [ RQ_IDX_W-1:0] row_idx;
      tmc_daddr_t                 col_addr;
      tmc_daddr_t                 row_addr;
      logic       [ROB_IDX_W-1:0] slot;
      logic       [ WQ_IDX_W-1:0] tie;
      logic       [   PORT_W-1:0] port;
      col_oh   = pick_oh[REQ_HALF+2*h+REQ_COL];
      row_oh   = pick_oh[REQ_HALF+2*h+REQ_ROW];
      col_idx  = '0;
      row_idx  = '0;
      col_addr = '0;
      row_addr = '0;
      slot     = '0;
      tie      = '0;
      port     = '0;
      for (int e = 0; e < RQ_DEPTH; e++) begin
        col_idx |= col_oh[e] ? RQ_IDX_W'(e) : '0;
        col_addr |= col_oh[e] ? i_addr[e] : '0;
        slot |= col_oh[e] ? i_slot[e] : '0;
        tie |= col_oh[e] ? i_tie[e] : '0;
        row_idx |= row_oh[e] ? RQ_IDX_W'(e) : '0;
        row_addr |= row_oh[e] ? i_addr[e] : '0;
        port |= row_oh[e] ? i_port[e] : '0;
      end

      col_half[h]          = '0;
      col_half[h].valid    = |col_oh;
      col_half[h].kind     = |(col_oh & i_tied) ? COL_FWD : COL_RD;
      col_half[h].idx      = col_idx;
      col_half[h].addr     = col_addr;
      col_half[h].slot     = slot;
      col_half[h].tie      = tie;
      col_half[h].aged     = |(col_oh & i_aged);
      col_half[h].scrub    = |(col_oh & i_scrub);

      // the row candidate needs no column address
      row_half[h]          = '0;
      row_half[h].valid    = |row_oh;
      row_half[h].idx      = row_idx;
      row_half[h].addr     = row_addr;
      row_half[h].addr.col = '0;
      row_half[h].port     = port;
      row_half[h].scrub    = |(row_oh & i_scrub);
      row_half[h].prio     = row_prio[h];
    end
  end

  // the overall winner's half comes first
  assign col_upper_first = |(pick_oh[REQ_COL] & upper);
  assign row_upper_first = |(pick_oh[REQ_ROW] & upper);

  assign o_col[0]        = col_upper_first ? col_half[1] : col_half[0];
  assign o_col[1]        = col_upper_first ? col_half[0] : col_half[1];
  // The first candidate's class is the overall class, which comes without the age matrix.
  always_comb begin
    o_row[0]      = row_upper_first ? row_half[1] : row_half[0];
    o_row[0].prio = row_prio_all;
    o_row[1]      = row_upper_first ? row_half[0] : row_half[1];
  end

`ifndef SYNTHESIS
  a_pick_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (o_pick[0] & ~i_col_base) == '0 && (o_pick[1] & ~i_row_base) == '0)
  else $error("stage 2 picked a read entry that is not a candidate");

  a_first_overall :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_oh[REQ_COL] & ~o_pick[0]) == '0 && (pick_oh[REQ_ROW] & ~o_pick[1]) == '0)
  else $error("the overall winner is not the winner of its half");

  a_first_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_row[0].prio == (row_upper_first ? row_prio[1] : row_prio[0]))
  else $error("the first row candidate's class is not that of its half");

  a_second_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!o_col[1].valid || o_col[0].valid) && (!o_row[1].valid || o_row[0].valid))
  else $error("a second candidate without a first");
`endif

endmodule
