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
      // What the scheduler sees. Internal state is left out because PDR finds its own
      // invariant, and each internal assertion would only be another property to prove.
      assert (gold_rd_valid == mut_rd_valid);
      assert (gold_wr_valid == mut_wr_valid);
      if (gold_rd_valid != '0) assert (gold_rd == mut_rd);
      if (gold_wr_valid != '0) assert (gold_wr == mut_wr && gold_wr_data == mut_wr_data);
    end
  end

endmodule
