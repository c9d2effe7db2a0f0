// RAS logger of both subchannels and the shared patrol scrubber
module tmc_ras
  import tmc_pkg::*;
(
  input  logic                                                      clk,
  input  logic                                                      rst_n,
  input  tmc_cfg_t                                                  i_cfg,
  input  tmc_ras_cfg_t                                              i_ras_cfg,
  input  logic            [NUM_SC-1:0]                              i_clear,
  // decoded reads with an error
  input  logic            [NUM_SC-1:0]                              i_ecc_valid,
  input  tmc_err_rec_t    [NUM_SC-1:0]                              i_ecc_rec,
  // scrub reads
  output logic            [NUM_SC-1:0]                              o_scrub_rd_valid,
  output tmc_req_t                                                  o_scrub_rd,
  input  logic            [NUM_SC-1:0]                              i_scrub_rd_ready,
  input  logic            [NUM_SC-1:0]                              i_scrub_ret_valid,
  input  tmc_ecc_status_e [NUM_SC-1:0]                              i_scrub_ret_status,
  input  logic            [NUM_SC-1:0][LINE_W-1:0]                  i_scrub_ret_data,
  // scrub write-backs
  output logic            [NUM_SC-1:0]                              o_scrub_wr_valid,
  output tmc_req_t                                                  o_scrub_wr,
  output logic            [LINE_W-1:0]                              o_scrub_wr_data,
  input  logic            [NUM_SC-1:0]                              i_scrub_wr_ready,
  input  logic            [NUM_SC-1:0]                              i_scrub_wr_drop,
  input  logic            [NUM_SC-1:0][       1:0]                  i_wr_event_valid,
  input  logic            [NUM_SC-1:0][       1:0][LINE_ADDR_W-1:0] i_wr_event_line,
  // sequencer quiesce
  input  logic                                                      i_hold,
  input  logic            [NUM_SC-1:0]                              i_fenced,
  output tmc_ras_status_t [NUM_SC-1:0]                              o_status
);

  for (genvar s = 0; s < NUM_SC; s++) begin : g_log
    tmc_ras_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_ce_threshold(i_ras_cfg.ce_threshold),
      .i_clear       (i_clear[s]),
      .i_valid       (i_ecc_valid[s]),
      .i_rec         (i_ecc_rec[s]),
      .o_status      (o_status[s])
    );
  end

  tmc_ras_scrub u_scrub (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (i_cfg),
    .i_ras_cfg       (i_ras_cfg),
    .i_hold          (i_hold),
    .i_fenced        (i_fenced),
    .o_rd_valid      (o_scrub_rd_valid),
    .o_rd            (o_scrub_rd),
    .i_rd_ready      (i_scrub_rd_ready),
    .i_ret_valid     (i_scrub_ret_valid),
    .i_ret_status    (i_scrub_ret_status),
    .i_ret_data      (i_scrub_ret_data),
    .o_wr_valid      (o_scrub_wr_valid),
    .o_wr            (o_scrub_wr),
    .o_wr_data       (o_scrub_wr_data),
    .i_wr_ready      (i_scrub_wr_ready),
    .i_wr_event_valid(i_wr_event_valid),
    .i_wr_event_line (i_wr_event_line)
  );

`ifndef SYNTHESIS
  // a taken write-back is done whether the scheduler inserted it or dropped it
  for (genvar s = 0; s < NUM_SC; s++) begin : g_check
    a_drop_with_take :
    assert property (@(posedge clk) disable iff (!rst_n)
      i_scrub_wr_drop[s] |-> o_scrub_wr_valid[s] && i_scrub_wr_ready[s])
    else $error("scrub write-back dropped without being taken");
  end
`endif

endmodule
