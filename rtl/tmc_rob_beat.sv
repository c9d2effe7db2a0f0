// Line buffer and R beats of one port. Fetched lines queue here in beat order, and the burst at
// the head of the start queue turns them into beats, each taking the 32-byte half of its line
// that holds the beat address. A line arriving into an empty buffer feeds the R register in the
// same cycle. A line is popped, and its slot freed, once the burst has left it.
module tmc_rob_beat
  import tmc_pkg::*;
  import tmc_rob_pkg::*;
#(
  parameter int ID_W = 8
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  // picked bursts
  input  logic                                         i_start_valid,
  output logic                                         o_start_ready,
  input  tmc_rob_start_t                               i_start,
  input  logic           [       ID_W-1:0]             i_start_id,
  // line fetches, data one cycle later
  input  logic                                         i_fetch_valid,
  input  tmc_rob_fetch_t                               i_fetch,
  output logic                                         o_fetch_ok,
  input  logic           [     NUM_SC-1:0][LINE_W-1:0] i_rd_data,
  input  logic           [     NUM_SC-1:0]             i_rd_err,
  input  logic           [     NUM_SC-1:0][LINE_W-1:0] i_ret_data,
  input  logic           [     NUM_SC-1:0]             i_ret_err,
  // slot and burst release
  output logic                                         o_free,
  output tmc_rob_loc_t                                 o_free_loc,
  output logic                                         o_retire,
  output logic           [BURST_IDX_W-1:0]             o_retire_burst,
  // R
  output logic                                         o_rvalid,
  input  logic                                         i_rready,
  output logic           [       ID_W-1:0]             o_rid,
  output logic           [ AXI_DATA_W-1:0]             o_rdata,
  output logic           [            1:0]             o_rresp,
  output logic                                         o_rlast
);

  localparam int LPTR_W = (LINE_DEPTH > 1) ? $clog2(LINE_DEPTH) : 1;
  localparam int START_W = $bits(tmc_rob_start_t);
  localparam int START_DEPTH = 4;
  localparam int SCNT_W = $clog2(START_DEPTH + 1);

  // start queue
  logic                                          bq_push;
  logic                                          bq_pop;
  logic                                          cur_valid;
  logic                                          bq_full;
  logic           [      SCNT_W-1:0]             bq_count;
  logic                                          bq_empty;
  logic           [ID_W+START_W-1:0]             bq_head;
  tmc_rob_start_t                                cur;
  logic           [        ID_W-1:0]             cur_id;

  // line in flight, its source one-hot over bank reads and returns
  logic                                          infl_valid_r;
  tmc_rob_loc_t                                  infl_loc_r;
  logic                                          infl_free_r;
  logic           [    2*NUM_SC-1:0]             in_src_r;
  logic           [    2*NUM_SC-1:0]             in_src;
  logic           [      LINE_W-1:0]             in_data;
  logic                                          in_err;

  // line buffer
  logic           [  LINE_DEPTH-1:0][LINE_W-1:0] lf_data_r;
  logic           [  LINE_DEPTH-1:0]             lf_err_r;
  tmc_rob_loc_t   [  LINE_DEPTH-1:0]             lf_loc_r;
  logic           [  LINE_DEPTH-1:0]             lf_free_r;
  logic           [      LPTR_W-1:0]             lf_rd_r;
  logic           [      LPTR_W-1:0]             lf_wr_r;
  logic           [  LINE_CNT_W-1:0]             lf_cnt_r;
  logic           [  LINE_CNT_W-1:0]             lf_cnt_nxt;
  logic           [  LINE_CNT_W-1:0]             line_cnt_r;
  logic                                          lf_push;
  logic                                          head_valid;
  logic           [             2:0]             head_src;
  logic           [      HALF_W-1:0]             head_half;
  logic                                          head_err;
  tmc_rob_loc_t                                  head_loc;
  logic                                          head_free;

  // beat walk
  logic                                          going_r;
  logic           [     BADDR_W-1:0]             addr_r;
  logic           [     BEATS_W-1:0]             left_r;
  logic           [     BADDR_W-1:0]             addr;
  logic           [     BEATS_W-1:0]             left;
  logic           [     BADDR_W-1:0]             bytes;
  logic           [     BADDR_W-1:0]             addr_step;
  logic           [     BADDR_W-1:0]             addr_next;
  logic                                          line_change;
  logic                                          beat_last;
  logic                                          load;
  logic                                          pop_line;

  // R register
  logic                                          rvalid_r;
  logic           [        ID_W-1:0]             rid_r;
  logic           [  AXI_DATA_W-1:0]             rdata_r;
  logic           [             1:0]             rresp_r;
  logic                                          rlast_r;
  logic           [ BURST_IDX_W-1:0]             rburst_r;

  // Picks reach the queue one cycle after they are made, so ready means room for two.
  tmc_fifo #(
    .WIDTH(ID_W + START_W),
    .DEPTH(START_DEPTH)
  ) u_start_queue (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_push (bq_push),
    .i_data ({i_start_id, i_start}),
    .o_full (bq_full),
    .i_pop  (bq_pop),
    .o_data (bq_head),
    .o_empty(bq_empty),
    .o_count(bq_count)
  );

  // a burst arriving at an empty queue is sent from at once
  always_comb begin
    if (bq_empty) begin
      cur_valid = i_start_valid;
      cur_id    = i_start_id;
      cur       = i_start;
    end else begin
      cur_valid = 1'b1;
      cur_id    = bq_head[ID_W+START_W-1:START_W];
      cur       = bq_head[START_W-1:0];
    end
  end

  assign o_start_ready = 32'(bq_count) + 2 <= START_DEPTH;

  // Incoming line and buffer head. The selects are one-hot and come from flops, so each data
  // bit is a flat AND-OR rather than a chain of muxes.
  always_comb begin
    for (int b = 0; b < NUM_SC; b++) begin
      in_src[b]        = i_fetch_valid && !i_fetch.bypass && (i_fetch.loc.bank == SC_W'(b));
      in_src[NUM_SC+b] = i_fetch_valid && i_fetch.bypass && (i_fetch.loc.bank == SC_W'(b));
    end

    in_data = '0;
    in_err  = 1'b0;
    for (int b = 0; b < NUM_SC; b++) begin
      in_data = in_data | ({LINE_W{in_src_r[b]}} & i_rd_data[b]) |
        ({LINE_W{in_src_r[NUM_SC+b]}} & i_ret_data[b]);
      in_err = in_err | (in_src_r[b] && i_rd_err[b]) | (in_src_r[NUM_SC+b] && i_ret_err[b]);
    end

    head_src[0] = lf_cnt_r == '0;
    head_src[1] = (lf_cnt_r != '0) && (lf_rd_r == '0);
    head_src[2] = (lf_cnt_r != '0) && (lf_rd_r != '0);
    if (lf_cnt_r == '0) begin
      head_valid = infl_valid_r;
      head_err   = in_err;
      head_loc   = infl_loc_r;
      head_free  = infl_free_r;
    end else begin
      head_valid = 1'b1;
      head_err   = lf_err_r[lf_rd_r];
      head_loc   = lf_loc_r[lf_rd_r];
      head_free  = lf_free_r[lf_rd_r];
    end
  end

  // beat address walk
  always_comb begin
    addr      = going_r ? addr_r : cur.addr;
    left      = going_r ? left_r : cur.len;
    bytes     = BADDR_W'(1) << cur.size;
    addr_step = addr + bytes;
    if (cur.wrap) begin
      addr_next = (addr & ~cur.wrap_mask) | (addr_step & cur.wrap_mask);
    end else begin
      addr_next = (addr & ~(bytes - 1'b1)) + bytes;
    end
    line_change = addr_next[11:6] != addr[11:6];

    // the half of the head line that holds the beat address
    head_half   = '0;
    for (int h = 0; h < 2; h++) begin
      automatic logic take = addr[5] == 1'(h);
      head_half = head_half | ({HALF_W{head_src[0] && take}} & in_data[h*HALF_W+:HALF_W]) |
        ({HALF_W{head_src[1] && take}} & lf_data_r[0][h*HALF_W+:HALF_W]) |
        ({HALF_W{head_src[2] && take}} & lf_data_r[1][h*HALF_W+:HALF_W]);
    end
    beat_last  = left == '0;
    load       = cur_valid && (cur.err_burst || head_valid) && (!rvalid_r || i_rready);
    pop_line   = load && !cur.err_burst && (beat_last || line_change);
    bq_pop     = load && beat_last && !bq_empty;
    bq_push    = i_start_valid && !(bq_empty && load && beat_last);
    lf_push    = infl_valid_r && !((lf_cnt_r == '0) && pop_line);
    lf_cnt_nxt = lf_cnt_r + LINE_CNT_W'(lf_push) - LINE_CNT_W'(pop_line && (lf_cnt_r != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      infl_valid_r <= 1'b0;
      in_src_r     <= '0;
      lf_rd_r      <= '0;
      lf_wr_r      <= '0;
      lf_cnt_r     <= '0;
      line_cnt_r   <= '0;
      going_r      <= 1'b0;
      rvalid_r     <= 1'b0;
    end else begin
      infl_valid_r <= i_fetch_valid;
      in_src_r     <= in_src;
      if (lf_push) begin
        lf_wr_r <= (lf_wr_r == LPTR_W'(LINE_DEPTH - 1)) ? '0 : lf_wr_r + 1'b1;
      end
      if (pop_line && (lf_cnt_r != '0)) begin
        lf_rd_r <= (lf_rd_r == LPTR_W'(LINE_DEPTH - 1)) ? '0 : lf_rd_r + 1'b1;
      end
      lf_cnt_r   <= lf_cnt_nxt;
      line_cnt_r <= line_cnt_r + LINE_CNT_W'(i_fetch_valid) - LINE_CNT_W'(pop_line);
      if (load) begin
        going_r <= !beat_last;
      end
      if (load) begin
        rvalid_r <= 1'b1;
      end else if (i_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    infl_loc_r  <= i_fetch.loc;
    infl_free_r <= i_fetch.free;
    if (lf_push) begin
      lf_data_r[lf_wr_r] <= in_data;
      lf_err_r[lf_wr_r]  <= in_err;
      lf_loc_r[lf_wr_r]  <= infl_loc_r;
      lf_free_r[lf_wr_r] <= infl_free_r;
    end
    if (load) begin
      addr_r   <= addr_next;
      left_r   <= left - 1'b1;
      rid_r    <= cur_id;
      rlast_r  <= beat_last;
      rburst_r <= cur.burst;
      if (cur.err_burst) begin
        rdata_r <= '0;
        rresp_r <= cur.resp;
      end else begin
        rdata_r <= head_half;
        rresp_r <= head_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  assign o_fetch_ok     = line_cnt_r < LINE_CNT_W'(LINE_DEPTH);
  assign o_free         = pop_line && head_free;
  assign o_free_loc     = head_loc;
  assign o_retire       = rvalid_r && i_rready && rlast_r;
  assign o_retire_burst = rburst_r;
  assign o_rvalid       = rvalid_r;
  assign o_rid          = rid_r;
  assign o_rdata        = rdata_r;
  assign o_rresp        = rresp_r;
  assign o_rlast        = rlast_r;

`ifndef SYNTHESIS
  logic                   in_burst_r;
  logic [       ID_W-1:0] burst_id_r;
  logic [BURST_IDX_W-1:0] burst_idx_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_r <= 1'b0;
    end else if (rvalid_r && i_rready) begin
      in_burst_r  <= !rlast_r;
      burst_id_r  <= rid_r;
      burst_idx_r <= rburst_r;
    end
  end

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid_r && !i_rready |=> rvalid_r && $stable(
    rid_r
  ) && $stable(
    rdata_r
  ) && $stable(
    rresp_r
  ) && $stable(
    rlast_r
  ))
  else $error("R payload changed under backpressure");

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_burst_r && rvalid_r |-> (rid_r == burst_id_r) && (rburst_r == burst_idx_r))
  else $error("R burst interleaved with another");

  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_start_valid |-> !bq_full)
  else $error("start queue overflow");

  a_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_fetch_valid |-> o_fetch_ok)
  else $error("line fetched without buffer room");

  a_line_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) lf_cnt_r <= LINE_CNT_W'(LINE_DEPTH))
  else $error("line buffer overflow");

  a_line_belongs :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> cur_valid)
  else $error("line buffered with no burst to take it");

  // The head select and the beat half read entries 0 and 1 by name.
  a_two_line_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (LINE_DEPTH == 2) && (32'(lf_rd_r) < 2) && (32'(lf_wr_r) < 2))
  else $error("line buffer is not the two entries that the head select reads");
`endif

endmodule
