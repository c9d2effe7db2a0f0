// Miter of tmc_ras_scrub against a mutant copy whose only change is the reset value of dirty_r
module equiv_scrub
  import tmc_pkg::*;
(
  input logic                                                      clk,
  input logic                                                      rst_n,
  input tmc_cfg_t                                                  i_cfg,
  input tmc_ras_cfg_t                                              i_ras_cfg,
  input logic                                                      i_hold,
  input logic            [NUM_SC-1:0]                              i_fenced,
  input logic            [NUM_SC-1:0]                              i_rd_ready,
  input logic            [NUM_SC-1:0]                              i_ret_valid,
  input tmc_ecc_status_e [NUM_SC-1:0]                              i_ret_status,
  input logic            [NUM_SC-1:0][LINE_W-1:0]                  i_ret_data,
  input logic            [NUM_SC-1:0]                              i_wr_ready,
  input logic            [NUM_SC-1:0][       1:0]                  i_wr_event_valid,
  input logic            [NUM_SC-1:0][       1:0][LINE_ADDR_W-1:0] i_wr_event_line
);

  logic     [NUM_SC-1:0] gold_rd_valid;
  tmc_req_t              gold_rd;
  logic     [NUM_SC-1:0] gold_wr_valid;
  tmc_req_t              gold_wr;
  logic     [LINE_W-1:0] gold_wr_data;
  logic     [NUM_SC-1:0] mut_rd_valid;
  tmc_req_t              mut_rd;
  logic     [NUM_SC-1:0] mut_wr_valid;
  tmc_req_t              mut_wr;
  logic     [LINE_W-1:0] mut_wr_data;
  logic                  first_cycle = 1'b1;

  // scrub_state_e encodings, which a hierarchical reference cannot reach
  localparam logic [2:0] STATE_OFF = 3'd0;
  localparam logic [2:0] STATE_MAP = 3'd1;
  localparam logic [2:0] STATE_RETURN = 3'd3;
  localparam logic [2:0] STATE_WRITE = 3'd4;

  tmc_ras_scrub u_gold (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (i_cfg),
    .i_ras_cfg       (i_ras_cfg),
    .i_hold          (i_hold),
    .i_fenced        (i_fenced),
    .o_rd_valid      (gold_rd_valid),
    .o_rd            (gold_rd),
    .i_rd_ready      (i_rd_ready),
    .i_ret_valid     (i_ret_valid),
    .i_ret_status    (i_ret_status),
    .i_ret_data      (i_ret_data),
    .o_wr_valid      (gold_wr_valid),
    .o_wr            (gold_wr),
    .o_wr_data       (gold_wr_data),
    .i_wr_ready      (i_wr_ready),
    .i_wr_event_valid(i_wr_event_valid),
    .i_wr_event_line (i_wr_event_line)
  );

  tmc_ras_scrub_mutant u_mut (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (i_cfg),
    .i_ras_cfg       (i_ras_cfg),
    .i_hold          (i_hold),
    .i_fenced        (i_fenced),
    .o_rd_valid      (mut_rd_valid),
    .o_rd            (mut_rd),
    .i_rd_ready      (i_rd_ready),
    .i_ret_valid     (i_ret_valid),
    .i_ret_status    (i_ret_status),
    .i_ret_data      (i_ret_data),
    .o_wr_valid      (mut_wr_valid),
    .o_wr            (mut_wr),
    .o_wr_data       (mut_wr_data),
    .i_wr_ready      (i_wr_ready),
    .i_wr_event_valid(i_wr_event_valid),
    .i_wr_event_line (i_wr_event_line)
  );

  // both copies start in reset
  always @(posedge clk) first_cycle <= 1'b0;

  always @(*) begin
    if (first_cycle) assume (!rst_n);
  end

  always @(posedge clk) begin
    if (!first_cycle) begin
      // what the scheduler sees
      assert (gold_rd_valid == mut_rd_valid);
      assert (gold_wr_valid == mut_wr_valid);
      if (gold_rd_valid != '0) assert (gold_rd == mut_rd);
      if (gold_wr_valid != '0) assert (gold_wr == mut_wr && gold_wr_data == mut_wr_data);

      // Induction helpers: the copies agree on all state but the dirty flag, and that differs
      // only before a read has been taken, which is before any write-back can be offered.
      assert (u_gold.state_r == u_mut.state_r);
      assert (u_gold.line_r == u_mut.line_r);
      assert (u_gold.sc_r == u_mut.sc_r);
      assert (u_gold.wait_r == u_mut.wait_r);
      assert (u_gold.event_valid_r == u_mut.event_valid_r);
      for (int e = 0; e < 2; e++) begin
        if (u_gold.event_valid_r[e]) assert (u_gold.event_line_r[e] == u_mut.event_line_r[e]);
      end
      if (u_gold.state_r != STATE_MAP && u_gold.state_r != STATE_OFF) begin
        assert (u_gold.addr_r == u_mut.addr_r);
      end
      if (u_gold.state_r == STATE_WRITE) assert (u_gold.data_r == u_mut.data_r);
      if (u_gold.state_r == STATE_RETURN || u_gold.state_r == STATE_WRITE) begin
        assert (u_gold.dirty_r == u_mut.dirty_r);
      end
    end
  end

endmodule
