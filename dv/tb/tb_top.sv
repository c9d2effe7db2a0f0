// Top-level testbench of tmc_top
module tb_top;
  import tmc_pkg::*;
  import tmc_tb_types_pkg::*;
  import tmc_tb_pkg::*;

  logic        clk = 1'b0;
  tb_dut_in_t  dut_in;
  tb_dut_out_t dut_out;

  tmc_tb_env   env;
  tmc_tb_seq_test   test;

  always #5 clk = ~clk;

  tmc_top #(
    .ID_W(TB_ID_W)
  ) dut (
    .clk              (clk),
    .rst_n            (dut_in.rst_n),
    .i_axi_awvalid    (dut_in.awvalid),
    .o_axi_awready    (dut_out.awready),
    .i_axi_awid       (dut_in.awid),
    .i_axi_awaddr     (dut_in.awaddr),
    .i_axi_awlen      (dut_in.awlen),
    .i_axi_awsize     (dut_in.awsize),
    .i_axi_awburst    (dut_in.awburst),
    .i_axi_awlock     (dut_in.awlock),
    .i_axi_awcache    (dut_in.awcache),
    .i_axi_awprot     (dut_in.awprot),
    .i_axi_awqos      (dut_in.awqos),
    .i_axi_wvalid     (dut_in.wvalid),
    .o_axi_wready     (dut_out.wready),
    .i_axi_wdata      (dut_in.wdata),
    .i_axi_wstrb      (dut_in.wstrb),
    .i_axi_wlast      (dut_in.wlast),
    .o_axi_bvalid     (dut_out.bvalid),
    .i_axi_bready     (dut_in.bready),
    .o_axi_bid        (dut_out.bid),
    .o_axi_bresp      (dut_out.bresp),
    .i_axi_arvalid    (dut_in.arvalid),
    .o_axi_arready    (dut_out.arready),
    .i_axi_arid       (dut_in.arid),
    .i_axi_araddr     (dut_in.araddr),
    .i_axi_arlen      (dut_in.arlen),
    .i_axi_arsize     (dut_in.arsize),
    .i_axi_arburst    (dut_in.arburst),
    .i_axi_arlock     (dut_in.arlock),
    .i_axi_arcache    (dut_in.arcache),
    .i_axi_arprot     (dut_in.arprot),
    .i_axi_arqos      (dut_in.arqos),
    .o_axi_rvalid     (dut_out.rvalid),
    .i_axi_rready     (dut_in.rready),
    .o_axi_rid        (dut_out.rid),
    .o_axi_rdata      (dut_out.rdata),
    .o_axi_rresp      (dut_out.rresp),
    .o_axi_rlast      (dut_out.rlast),
    .i_apb_psel       (dut_in.psel),
    .i_apb_penable    (dut_in.penable),
    .i_apb_pwrite     (dut_in.pwrite),
    .i_apb_paddr      (dut_in.paddr),
    .i_apb_pwdata     (dut_in.pwdata),
    .i_apb_pstrb      (dut_in.pstrb),
    .i_apb_pprot      (dut_in.pprot),
    .o_apb_pready     (dut_out.pready),
    .o_apb_prdata     (dut_out.prdata),
    .o_apb_pslverr    (dut_out.pslverr),
    .o_phy_cmd        (dut_out.phy_cmd),
    .o_phy_wdata      (dut_out.phy_wdata),
    .o_phy_wdata_en   (dut_out.phy_wdata_en),
    .i_phy_rdata      (dut_in.phy_rdata),
    .i_phy_rdata_valid(dut_in.phy_rdata_valid),
    .i_phy_alert      (dut_in.phy_alert),
    .o_dram_reset_n   (dut_out.dram_reset_n),
    .i_phy_ready      (dut_in.phy_ready),
    .o_phy_clk_chg_req(dut_out.phy_clk_chg_req),
    .i_phy_clk_chg_ack(dut_in.phy_clk_chg_ack),
    .i_temp_high      (dut_in.temp_high),
    .o_irq            (dut_out.irq)
  );

`ifndef TMC_GLS  // a netlist has no scheduler internals
  // diagnostic probe of the scheduler stages, for the idle-cause statistics only
  tb_sched_probe_t sched_probe[NUM_SC];

  for (genvar s = 0; s < NUM_SC; s++) begin : g_probe
    assign sched_probe[s].col_cand   = dut.g_sc[s].u_subch.u_sched.col_cur.valid;
    assign sched_probe[s].col_issued = dut.g_sc[s].u_subch.u_sched.col_done.valid;
    assign sched_probe[s].col_fwd    =
      dut.g_sc[s].u_subch.u_sched.col_done.kind == tmc_sched_pkg::COL_FWD;
    assign sched_probe[s].row_cand   = dut.g_sc[s].u_subch.u_sched.row_cur.valid;
    assign sched_probe[s].row_issued = dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.valid &&
      dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.cmd inside {CMD_ACT, CMD_PREPB};
    assign sched_probe[s].row_maint  = dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.valid &&
      !(dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.cmd inside {CMD_ACT, CMD_PREPB});
    assign sched_probe[s].drain      = dut.g_sc[s].u_subch.u_sched.i_maint.valid &&
      dut.g_sc[s].u_subch.u_sched.i_maint.drain;
    assign sched_probe[s].rq_empty   = dut.g_sc[s].u_subch.u_sched.rq_count == '0;
    assign sched_probe[s].wq_empty   = dut.g_sc[s].u_subch.u_sched.wq_count == '0;
    assign sched_probe[s].write_mode = dut.g_sc[s].u_subch.u_sched.write_mode_r;
  end
`endif

  // The models sample the cycle that just ended and compute the next inputs, which reach the
  // design after this edge like the outputs of a flop.
  always @(posedge clk) begin
    if (env != null) begin
`ifndef TMC_GLS
      foreach (sched_probe[s]) env.cmd_stats.probe(s, sched_probe[s]);
`endif
      env.step(dut_out);
      dut_in <= env.drive;
    end
  end

  initial begin
    string message;
    int    verbosity;
    if ($value$plusargs("verbose=%d", verbosity)) tmc_tb_log::verbosity = verbosity;
    env     = new();
    message = env.cfg.load_plusargs();
    if (message != "") tmc_tb_log::fail(message);
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    test = new(env);
    test.run();
  end
endmodule
