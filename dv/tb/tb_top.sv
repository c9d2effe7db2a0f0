// Top-level testbench of tmc_top
module tb_top;
  import tmc_pkg::*;
  import tmc_tb_types_pkg::*;
  import tmc_tb_pkg::*;

  logic        clk = 1'b0;
  tb_dut_in_t  dut_in;
  tb_dut_out_t dut_out;

  tmc_tb_env        env;
  tmc_tb_scrub_test test;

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
    assign sched_probe[s].col_cand   = dut.g_sc[s].u_subch.u_sched.col_cand[0].valid ||
      dut.g_sc[s].u_subch.u_sched.col_cand[1].valid;
    assign sched_probe[s].col_issued = dut.g_sc[s].u_subch.u_sched.col_done.valid;
    assign sched_probe[s].col_fwd    =
      dut.g_sc[s].u_subch.u_sched.col_done.kind == tmc_sched_pkg::COL_FWD;
    assign sched_probe[s].row_cand   = dut.g_sc[s].u_subch.u_sched.row_cand[0].valid ||
      dut.g_sc[s].u_subch.u_sched.row_cand[1].valid;
    assign sched_probe[s].row_issued = dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.valid &&
      dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.cmd inside {CMD_ACT, CMD_PREPB};
    assign sched_probe[s].row_maint  = dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.valid &&
      !(dut.g_sc[s].u_subch.u_sched.o_issue[1].cmd.cmd inside {CMD_ACT, CMD_PREPB});
    assign sched_probe[s].drain      = dut.g_sc[s].u_subch.u_sched.i_maint.valid &&
      dut.g_sc[s].u_subch.u_sched.i_maint.drain;
    assign sched_probe[s].rq_empty   = dut.g_sc[s].u_subch.u_sched.rq_count == '0;
    assign sched_probe[s].wq_empty   = dut.g_sc[s].u_subch.u_sched.wq_count == '0;
    assign sched_probe[s].write_mode = dut.g_sc[s].u_subch.u_sched.write_mode_r;
    assign sched_probe[s].rq_count   = dut.g_sc[s].u_subch.u_sched.rq_count;
    assign sched_probe[s].wq_count   = dut.g_sc[s].u_subch.u_sched.wq_count;

    // Stage 1: every queued miss, and the gate that holds it back from the row pick. The two
    // entries that stage 2 takes in this cycle are on their way to stage 3, and their banks,
    // like that of an ACT of stage 3, count as open already.
    always_comb begin
      tmc_act_gate_t              gate;
      tmc_maint_req_t             maint;
      logic                       write_mode;
      logic           [NUM_BANKS-1:0] opening;
      gate       = dut.g_sc[s].u_subch.act_gate;
      opening    = dut.g_sc[s].u_subch.u_sched.o_bank_open |
        dut.g_sc[s].u_subch.u_sched.u_issue.act_oh | dut.g_sc[s].u_subch.u_sched.row_oh_nxt[0] |
        dut.g_sc[s].u_subch.u_sched.row_oh_nxt[1];
      maint      = dut.g_sc[s].u_subch.u_sched.i_maint;
      write_mode = dut.g_sc[s].u_subch.u_sched.write_mode_r;
      sched_probe[s].miss        = '0;
      sched_probe[s].miss_closed = '0;
      sched_probe[s].miss_timed  = '0;
      sched_probe[s].miss_ready  = '0;
      sched_probe[s].miss_held   = '0;
      sched_probe[s].miss_banks  = '0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        sched_probe[s].drain_rank[r] = maint.valid && maint.drain && maint.rank == RANK_W'(r);
      end
      for (int e = 0; e < RQ_DEPTH + WQ_DEPTH; e++) begin
        tmc_daddr_t           addr;
        logic                 miss;
        logic                 ready;
        logic                 aged;
        logic                 port_blocked;
        logic                 capped;
        logic                 wq;
        int                   bank;
        int                   rank;
        int                   held;
        wq = e >= RQ_DEPTH;
        if (!wq) begin
          addr = dut.g_sc[s].u_subch.u_sched.u_rq.addr_r[e];
          miss = dut.g_sc[s].u_subch.u_sched.u_rq.valid_r[e] &&
            !dut.g_sc[s].u_subch.u_sched.u_rq.inflight_r[e] &&
            !dut.g_sc[s].u_subch.u_sched.u_rq.tied_now[e] &&
            !dut.g_sc[s].u_subch.u_sched.u_rq.hit_r[e] && !dut.g_sc[s].u_subch.u_sched.i_fence &&
            !(dut.g_sc[s].u_subch.u_sched.rq_row_take &&
              dut.g_sc[s].u_subch.u_sched.u_rq.pick_oh[1][e]);
          ready = dut.g_sc[s].u_subch.u_sched.u_rq.row_rdy_nxt[e];
          aged = dut.g_sc[s].u_subch.u_sched.u_rq.aged_r[e];
          port_blocked = gate.port_act_block[dut.g_sc[s].u_subch.u_sched.u_rq.port_r[e]] &&
            !dut.g_sc[s].u_subch.u_sched.u_rq.scrub_r[e];
          capped = !dut.g_sc[s].u_subch.u_sched.rq_row_allow;
        end else begin
          addr = dut.g_sc[s].u_subch.u_sched.u_wq.addr_r[e-RQ_DEPTH];
          miss = dut.g_sc[s].u_subch.u_sched.u_wq.valid_r[e-RQ_DEPTH] &&
            dut.g_sc[s].u_subch.u_sched.u_wq.pending_r[e-RQ_DEPTH] &&
            !dut.g_sc[s].u_subch.u_sched.u_wq.fill_wait_r[e-RQ_DEPTH] &&
            !dut.g_sc[s].u_subch.u_sched.u_wq.inflight_r[e-RQ_DEPTH] &&
            !dut.g_sc[s].u_subch.u_sched.u_wq.hit_r[e-RQ_DEPTH] &&
            !dut.g_sc[s].u_subch.u_sched.i_fence &&
            !(dut.g_sc[s].u_subch.u_sched.wq_row_take &&
              dut.g_sc[s].u_subch.u_sched.u_wq.pick_any[1][e-RQ_DEPTH]);
          ready = dut.g_sc[s].u_subch.u_sched.u_wq.row_rdy_nxt[e-RQ_DEPTH];
          aged = dut.g_sc[s].u_subch.u_sched.u_wq.aged_r[e-RQ_DEPTH];
          port_blocked =
            gate.port_act_block[dut.g_sc[s].u_subch.u_sched.u_wq.port_r[e-RQ_DEPTH]] &&
            !dut.g_sc[s].u_subch.u_sched.u_wq.scrub_r[e-RQ_DEPTH];
          capped = !dut.g_sc[s].u_subch.u_sched.wq_row_allow &&
            dut.g_sc[s].u_subch.u_sched.i_wbuf_full[e-RQ_DEPTH];
        end
        bank = int'(bank_index(addr));
        rank = int'(addr.rank);
        if (miss) begin
          sched_probe[s].miss[rank] = 1'b1;
          if (!opening[bank]) begin
            sched_probe[s].miss_closed[rank] = 1'b1;
            sched_probe[s].miss_banks[bank]  = 1'b1;
            if (dut.g_sc[s].u_subch.u_sched.i_act_soon[bank]) begin
              sched_probe[s].miss_timed[rank] = 1'b1;
              if (ready) begin
                sched_probe[s].miss_ready[rank] = 1'b1;
              end else begin
                // The miss check of the issue stage folds the PRAC gates in beside the refresh
                // block, so what it refuses beyond the refresh block is charged to PRAC.
                if (dut.g_sc[s].u_subch.ref_act_block[rank] ||
                    maint.valid && (maint.block_act || maint.drain) && int'(maint.rank) == rank)
                  held = GATE_REFRESH;
                else if (!dut.g_sc[s].u_subch.u_sched.miss_ok[bank]) held = GATE_PRAC;
                else if (port_blocked) held = GATE_PORT;
                else if (capped && !aged) held = wq == write_mode ? GATE_CAP_CURRENT : GATE_CAP_NEXT;
                else held = GATE_RECHECK;
                if (sched_probe[s].miss_held[rank][held] != '1)
                  sched_probe[s].miss_held[rank][held] += 8'd1;
              end
            end
          end
        end
      end
    end

    // Stage 3: the ACT that issued, or the first row candidate to a closed bank and the check
    // that it failed
    always_comb begin
      int  act;
      int  shown;
      logic open_any;
      act      = -1;
      open_any = 1'b0;
      for (int k = tmc_sched_pkg::NUM_CAND - 1; k >= 0; k--) begin
        if (dut.g_sc[s].u_subch.u_sched.u_issue.row_r[k].valid &&
            !dut.g_sc[s].u_subch.u_sched.u_issue.row_open[k])
          act = k;
      end
      for (int k = 0; k < tmc_sched_pkg::NUM_CAND; k++) begin
        open_any |= dut.g_sc[s].u_subch.u_sched.u_issue.row_r[k].valid &&
          dut.g_sc[s].u_subch.u_sched.u_issue.row_open[k];
      end
      sched_probe[s].pre_cand   = act < 0 && open_any;
      sched_probe[s].act_second = 1'b0;
      if (dut.g_sc[s].u_subch.u_sched.u_issue.row_go &&
          dut.g_sc[s].u_subch.u_sched.u_issue.row_issued_act) begin
        act = dut.g_sc[s].u_subch.u_sched.u_issue.row_second ? 1 : 0;
        sched_probe[s].act_second = act == 1;
      end
      shown = act < 0 ? 0 : act;
      sched_probe[s].act_rank = dut.g_sc[s].u_subch.u_sched.u_issue.row_r[shown].addr.rank;
      sched_probe[s].act_bank = bank_index(dut.g_sc[s].u_subch.u_sched.u_issue.row_r[shown].addr);
      if (act < 0) sched_probe[s].act_outcome = ROW_NONE;
      else if (dut.g_sc[s].u_subch.u_sched.u_issue.row_go &&
               dut.g_sc[s].u_subch.u_sched.u_issue.row_issued_act)
        sched_probe[s].act_outcome = ROW_ISSUED;
      else if (dut.g_sc[s].u_subch.u_sched.u_issue.row_go ||
               dut.g_sc[s].u_subch.u_sched.u_issue.maint_go)
        sched_probe[s].act_outcome = ROW_TAKEN;
      else if (dut.g_sc[s].u_subch.u_sched.u_issue.row_same_bank[act])
        sched_probe[s].act_outcome = ROW_SAME_BANK;
      else if (dut.g_sc[s].u_subch.u_sched.u_issue.row_act_gated[act])
        sched_probe[s].act_outcome = ROW_GATE;
      else if (dut.g_sc[s].u_subch.u_sched.u_issue.row_mask[act] == '0)
        sched_probe[s].act_outcome = ROW_TIMING;
      else sched_probe[s].act_outcome = ROW_CA;
    end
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
