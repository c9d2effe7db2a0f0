// Thielsen-DMC top level: four AXI4 ports, APB4 registers and two DDR5 subchannels
module tmc_top
  import tmc_pkg::*;
#(
  parameter int ID_W = 8
) (
  input  logic                                                    clk,
  input  logic                                                    rst_n,
  // AXI4 AW
  input  logic         [ NUM_PORTS-1:0]                           i_axi_awvalid,
  output logic         [ NUM_PORTS-1:0]                           o_axi_awready,
  input  logic         [ NUM_PORTS-1:0][      ID_W-1:0]           i_axi_awid,
  input  logic         [ NUM_PORTS-1:0][AXI_ADDR_W-1:0]           i_axi_awaddr,
  input  logic         [ NUM_PORTS-1:0][           7:0]           i_axi_awlen,
  input  logic         [ NUM_PORTS-1:0][           2:0]           i_axi_awsize,
  input  logic         [ NUM_PORTS-1:0][           1:0]           i_axi_awburst,
  input  logic         [ NUM_PORTS-1:0]                           i_axi_awlock,
  input  logic         [ NUM_PORTS-1:0][           3:0]           i_axi_awcache,
  input  logic         [ NUM_PORTS-1:0][           2:0]           i_axi_awprot,
  input  logic         [ NUM_PORTS-1:0][           3:0]           i_axi_awqos,
  // AXI4 W
  input  logic         [ NUM_PORTS-1:0]                           i_axi_wvalid,
  output logic         [ NUM_PORTS-1:0]                           o_axi_wready,
  input  logic         [ NUM_PORTS-1:0][AXI_DATA_W-1:0]           i_axi_wdata,
  input  logic         [ NUM_PORTS-1:0][AXI_STRB_W-1:0]           i_axi_wstrb,
  input  logic         [ NUM_PORTS-1:0]                           i_axi_wlast,
  // AXI4 B
  output logic         [ NUM_PORTS-1:0]                           o_axi_bvalid,
  input  logic         [ NUM_PORTS-1:0]                           i_axi_bready,
  output logic         [ NUM_PORTS-1:0][      ID_W-1:0]           o_axi_bid,
  output logic         [ NUM_PORTS-1:0][           1:0]           o_axi_bresp,
  // AXI4 AR
  input  logic         [ NUM_PORTS-1:0]                           i_axi_arvalid,
  output logic         [ NUM_PORTS-1:0]                           o_axi_arready,
  input  logic         [ NUM_PORTS-1:0][      ID_W-1:0]           i_axi_arid,
  input  logic         [ NUM_PORTS-1:0][AXI_ADDR_W-1:0]           i_axi_araddr,
  input  logic         [ NUM_PORTS-1:0][           7:0]           i_axi_arlen,
  input  logic         [ NUM_PORTS-1:0][           2:0]           i_axi_arsize,
  input  logic         [ NUM_PORTS-1:0][           1:0]           i_axi_arburst,
  input  logic         [ NUM_PORTS-1:0]                           i_axi_arlock,
  input  logic         [ NUM_PORTS-1:0][           3:0]           i_axi_arcache,
  input  logic         [ NUM_PORTS-1:0][           2:0]           i_axi_arprot,
  input  logic         [ NUM_PORTS-1:0][           3:0]           i_axi_arqos,
  // AXI4 R
  output logic         [ NUM_PORTS-1:0]                           o_axi_rvalid,
  input  logic         [ NUM_PORTS-1:0]                           i_axi_rready,
  output logic         [ NUM_PORTS-1:0][      ID_W-1:0]           o_axi_rid,
  output logic         [ NUM_PORTS-1:0][AXI_DATA_W-1:0]           o_axi_rdata,
  output logic         [ NUM_PORTS-1:0][           1:0]           o_axi_rresp,
  output logic         [ NUM_PORTS-1:0]                           o_axi_rlast,
  // APB4
  input  logic                                                    i_apb_psel,
  input  logic                                                    i_apb_penable,
  input  logic                                                    i_apb_pwrite,
  input  logic         [APB_ADDR_W-1:0]                           i_apb_paddr,
  input  logic         [          31:0]                           i_apb_pwdata,
  input  logic         [           3:0]                           i_apb_pstrb,
  input  logic         [           2:0]                           i_apb_pprot,
  output logic                                                    o_apb_pready,
  output logic         [          31:0]                           o_apb_prdata,
  output logic                                                    o_apb_pslverr,
  // PHY, one interface per subchannel
  output tmc_phy_cmd_t [    NUM_SC-1:0][ NUM_SLOTS-1:0]           o_phy_cmd,
  output logic         [    NUM_SC-1:0][    NUM_UI-1:0][UI_W-1:0] o_phy_wdata,
  output logic         [    NUM_SC-1:0][    NUM_UI-1:0]           o_phy_wdata_en,
  input  logic         [    NUM_SC-1:0][    NUM_UI-1:0][UI_W-1:0] i_phy_rdata,
  input  logic         [    NUM_SC-1:0][    NUM_UI-1:0]           i_phy_rdata_valid,
  input  logic         [    NUM_SC-1:0]                           i_phy_alert,
  output logic         [    NUM_SC-1:0]                           o_dram_reset_n,
  input  logic         [    NUM_SC-1:0]                           i_phy_ready,
  output logic         [    NUM_SC-1:0]                           o_phy_clk_chg_req,
  input  logic         [    NUM_SC-1:0]                           i_phy_clk_chg_ack,
  // temperature flag per subchannel
  input  logic         [    NUM_SC-1:0]                           i_temp_high,
  // interrupt
  output logic                                                    o_irq
);

  tmc_cfg_t                                                          cfg;
  tmc_timing_t                                                       tim;
  tmc_ref_cfg_t                                                      ref_cfg;
  tmc_prac_cfg_t                                                     prac_cfg;
  tmc_ras_cfg_t                                                      ras_cfg;
  logic              [   NUM_SC-1:0]                                 ras_clear;
  tmc_seq_cfg_t                                                      seq_cfg;
  tmc_seq_instr_t    [SEQ_DEPTH-1:0]                                 seq_prog;
  tmc_sc_status_t    [   NUM_SC-1:0]                                 sc_status;
  logic              [   NUM_SC-1:0]                                 sc_fenced;
  logic              [   NUM_SC-1:0]                                 temp_high_sync;
  logic              [   NUM_SC-1:0]                                 phy_ready_sync;
  logic              [   NUM_SC-1:0]                                 dram_reset_n;

  // init and power sequencer
  tmc_maint_req_t    [   NUM_SC-1:0]                                 seq_maint;
  logic              [   NUM_SC-1:0]                                 seq_own;
  logic              [   NUM_SC-1:0]                                 seq_yield;
  logic              [   NUM_SC-1:0]                                 seq_maint_ack;
  tmc_pwr_e          [   NUM_SC-1:0][MAX_RANKS-1:0]                  pwr;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  wake;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  ref_floor;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  debt_due;
  logic              [   NUM_SC-1:0]                                 ts_window;
  logic              [   NUM_SC-1:0]                                 srx_allowed;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  rank_pending;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  obligation;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  ref_urgent;
  logic              [   NUM_SC-1:0]                                 sc_alert;
  logic              [   NUM_SC-1:0]                                 clk_chg_req;
  logic              [   NUM_SC-1:0]                                 clk_chg_on_r;
  logic              [   NUM_SC-1:0][MAX_RANKS-1:0]                  quiet;
  logic              [   NUM_SC-1:0]                                 idle;
  logic              [   NUM_SC-1:0]                                 settled;
  logic              [   NUM_SC-1:0]                                 mrr_valid;
  logic              [   NUM_SC-1:0][     MR_W-1:0]                  mrr_data;
  logic                                                              host_hold;
  logic                                                              tim_copy;
  logic              [   NUM_SC-1:0]                                 dram_reset;
  logic                                                              seq_parked;
  tmc_seq_status_t                                                   seq_status;

  // maintenance and RAS status
  tmc_maint_status_t [   NUM_SC-1:0]                                 maint_status;
  tmc_ras_status_t   [   NUM_SC-1:0]                                 ras_status;
  tmc_issue_t        [   NUM_SC-1:0][NUM_SLOTS-1:0]                  issue;

  // error log and patrol scrubber
  logic              [   NUM_SC-1:0]                                 ecc_valid;
  tmc_err_rec_t      [   NUM_SC-1:0]                                 ecc_rec;
  logic              [   NUM_SC-1:0]                                 scrub_rd_valid;
  tmc_req_t                                                          scrub_rd;
  logic              [   NUM_SC-1:0]                                 scrub_rd_ready;
  logic              [   NUM_SC-1:0]                                 scrub_ret_valid;
  tmc_ecc_status_e   [   NUM_SC-1:0]                                 scrub_ret_status;
  logic              [   NUM_SC-1:0][   LINE_W-1:0]                  scrub_ret_data;
  logic              [   NUM_SC-1:0]                                 scrub_wr_valid;
  tmc_req_t                                                          scrub_wr;
  logic              [   LINE_W-1:0]                                 scrub_wr_data;
  logic              [   NUM_SC-1:0]                                 scrub_wr_ready;
  logic              [   NUM_SC-1:0]                                 scrub_wr_drop;
  logic              [   NUM_SC-1:0][          1:0]                  wr_event_valid;
  logic              [   NUM_SC-1:0][          1:0][LINE_ADDR_W-1:0] wr_event_line;

  // port to arbiter
  logic              [NUM_PORTS-1:0]                                 rd_req_valid;
  tmc_line_req_t     [NUM_PORTS-1:0]                                 rd_req;
  logic              [NUM_PORTS-1:0]                                 rd_req_grant;
  logic              [NUM_PORTS-1:0]                                 wr_req_valid;
  tmc_line_req_t     [NUM_PORTS-1:0]                                 wr_req;
  logic              [NUM_PORTS-1:0][   LINE_W-1:0]                  wr_data;
  logic              [NUM_PORTS-1:0][   MASK_W-1:0]                  wr_mask;
  logic              [NUM_PORTS-1:0]                                 wr_req_grant;

  // port to reorder buffer
  logic              [NUM_PORTS-1:0]                                 ar_desc_valid;
  logic              [NUM_PORTS-1:0]                                 ar_desc_ready;
  logic              [NUM_PORTS-1:0][     ID_W-1:0]                  ar_desc_id;
  tmc_ar_desc_t      [NUM_PORTS-1:0]                                 ar_desc;

  // slot allocation
  logic              [   NUM_SC-1:0]                                 slot_avail;
  logic              [   NUM_SC-1:0][ROB_IDX_W-1:0]                  slot;
  logic              [NUM_PORTS-1:0][   NUM_SC-1:0]                  quota_ok;
  logic              [   NUM_SC-1:0]                                 alloc;
  logic              [   NUM_SC-1:0][   PORT_W-1:0]                  alloc_port;

  // arbiter to subchannels
  logic              [   NUM_SC-1:0]                                 rd_ins_valid;
  tmc_rd_ins_t       [   NUM_SC-1:0]                                 rd_ins;
  logic              [   NUM_SC-1:0]                                 rq_ready;
  logic              [   NUM_SC-1:0]                                 wr_ins_valid;
  tmc_req_t          [   NUM_SC-1:0]                                 wr_ins;
  logic              [   NUM_SC-1:0][   LINE_W-1:0]                  wr_ins_data;
  logic              [   NUM_SC-1:0][   MASK_W-1:0]                  wr_ins_mask;
  logic              [   NUM_SC-1:0]                                 wr_ins_ready;

  // lookup state
  logic              [   NUM_SC-1:0][ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] wq_line;
  logic              [   NUM_SC-1:0][ WQ_DEPTH-1:0]                  wq_pending;
  logic              [   NUM_SC-1:0][NUM_BANKS-1:0]                  bank_open;
  logic              [   NUM_SC-1:0][NUM_BANKS-1:0][      ROW_W-1:0] bank_row;

  // subchannels to reorder buffer
  logic              [   NUM_SC-1:0]                                 hint_valid;
  logic              [   NUM_SC-1:0][ROB_IDX_W-1:0]                  hint_slot;
  logic              [   NUM_SC-1:0]                                 ret_valid;
  logic              [   NUM_SC-1:0][ROB_IDX_W-1:0]                  ret_slot;
  logic              [   NUM_SC-1:0][   LINE_W-1:0]                  ret_data;
  logic              [   NUM_SC-1:0]                                 ret_err;
  logic              [   NUM_SC-1:0]                                 fwd_valid;
  logic              [   NUM_SC-1:0][ROB_IDX_W-1:0]                  fwd_slot;
  logic              [   NUM_SC-1:0][   LINE_W-1:0]                  fwd_data;
  logic              [   NUM_SC-1:0]                                 fwd_credit;
  logic              [   NUM_SC-1:0]                                 err_valid;
  logic              [   NUM_SC-1:0][ROB_IDX_W-1:0]                  err_slot;
  logic              [   NUM_SC-1:0]                                 err_ready;

  // asynchronous status inputs
  tmc_sync #(
    .WIDTH(NUM_SC)
  ) u_sync_temp (
    .clk  (clk),
    .rst_n(rst_n),
    .i_d  (i_temp_high),
    .o_q  (temp_high_sync)
  );

  tmc_sync #(
    .WIDTH(NUM_SC)
  ) u_sync_phy_ready (
    .clk  (clk),
    .rst_n(rst_n),
    .i_d  (i_phy_ready),
    .o_q  (phy_ready_sync)
  );

  tmc_regs u_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_psel        (i_apb_psel),
    .i_penable     (i_apb_penable),
    .i_pwrite      (i_apb_pwrite),
    .i_paddr       (i_apb_paddr),
    .i_pwdata      (i_apb_pwdata),
    .i_pstrb       (i_apb_pstrb),
    .i_pprot       (i_apb_pprot),
    .o_pready      (o_apb_pready),
    .o_prdata      (o_apb_prdata),
    .o_pslverr     (o_apb_pslverr),
    .o_cfg         (cfg),
    .o_tim         (tim),
    .o_ref_cfg     (ref_cfg),
    .o_prac_cfg    (prac_cfg),
    .o_ras_cfg     (ras_cfg),
    .o_ras_clear   (ras_clear),
    .o_seq_cfg     (seq_cfg),
    .o_seq_prog    (seq_prog),
    .i_tim_copy    (tim_copy),
    .i_sc_status   (sc_status),
    .i_phy_ready   (phy_ready_sync),
    .i_temp_high   (temp_high_sync),
    .i_maint_status(maint_status),
    .i_ras_status  (ras_status),
    .i_seq_status  (seq_status),
    .o_dram_reset_n(dram_reset_n),
    .o_irq         (o_irq)
  );

  // The clock-change request waits while the registered Alert of its subchannel is up or an
  // obligation is open there, because the sequencer decided on it a cycle or more earlier.
  // Once on the pins it stays until the sequencer drops it, because the handshake must not
  // be withdrawn before its acknowledge.
  always_comb begin
    for (int s = 0; s < NUM_SC; s++) begin
      o_phy_clk_chg_req[s] = clk_chg_req[s] &&
        (clk_chg_on_r[s] || (!sc_alert[s] && !(|obligation[s])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_chg_on_r <= '0;
    end else begin
      clk_chg_on_r <= o_phy_clk_chg_req;
    end
  end

  // The sequencer drives the pin from the register once the slots are quiet.
  assign dram_reset = ~o_dram_reset_n;

  for (genvar s = 0; s < NUM_SC; s++) begin : g_fenced
    assign sc_fenced[s] = sc_status[s].fenced;
  end

  tmc_init_seq u_init_seq (
    .clk              (clk),
    .rst_n            (rst_n),
    .i_cfg            (cfg),
    .i_tim            (tim),
    .i_seq_cfg        (seq_cfg),
    .i_prog           (seq_prog),
    .i_issue          (issue),
    .o_seq_maint      (seq_maint),
    .o_seq_own        (seq_own),
    .o_seq_yield      (seq_yield),
    .i_seq_maint_ack  (seq_maint_ack),
    .o_pwr            (pwr),
    .i_wake           (wake),
    .i_rank_pending   (rank_pending),
    .i_obligation     (obligation),
    .i_ref_urgent     (ref_urgent),
    .i_quiet          (quiet),
    .i_ref_floor      (ref_floor),
    .i_debt_due       (debt_due),
    .i_ts_window      (ts_window),
    .i_srx_allowed    (srx_allowed),
    .i_ts_en          (prac_cfg.ts_en),
    .i_idle           (idle),
    .i_settled        (settled),
    .i_mrr_valid      (mrr_valid),
    .i_mrr_data       (mrr_data),
    .o_host_hold      (host_hold),
    .o_tim_copy       (tim_copy),
    .o_phy_clk_chg_req(clk_chg_req),
    .i_phy_clk_chg_ack(i_phy_clk_chg_ack),
    .i_dram_reset_n   (dram_reset_n),
    .o_dram_reset_n   (o_dram_reset_n),
    .o_parked         (seq_parked),
    .o_status         (seq_status)
  );

  tmc_ras u_ras (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_cfg             (cfg),
    .i_ras_cfg         (ras_cfg),
    .i_clear           (ras_clear),
    .i_ecc_valid       (ecc_valid),
    .i_ecc_rec         (ecc_rec),
    .o_scrub_rd_valid  (scrub_rd_valid),
    .o_scrub_rd        (scrub_rd),
    .i_scrub_rd_ready  (scrub_rd_ready),
    .i_scrub_ret_valid (scrub_ret_valid),
    .i_scrub_ret_status(scrub_ret_status),
    .i_scrub_ret_data  (scrub_ret_data),
    .o_scrub_wr_valid  (scrub_wr_valid),
    .o_scrub_wr        (scrub_wr),
    .o_scrub_wr_data   (scrub_wr_data),
    .i_scrub_wr_ready  (scrub_wr_ready),
    .i_scrub_wr_drop   (scrub_wr_drop),
    .i_wr_event_valid  (wr_event_valid),
    .i_wr_event_line   (wr_event_line),
    .i_hold            (host_hold),
    .i_fenced          (sc_fenced),
    .o_status          (ras_status)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tmc_axi_port #(
      .ID_W(ID_W),
      .PORT(PORT_W'(p))
    ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_cfg          (cfg),
      .i_awvalid      (i_axi_awvalid[p]),
      .o_awready      (o_axi_awready[p]),
      .i_awid         (i_axi_awid[p]),
      .i_awaddr       (i_axi_awaddr[p]),
      .i_awlen        (i_axi_awlen[p]),
      .i_awsize       (i_axi_awsize[p]),
      .i_awburst      (i_axi_awburst[p]),
      .i_awlock       (i_axi_awlock[p]),
      .i_awcache      (i_axi_awcache[p]),
      .i_awprot       (i_axi_awprot[p]),
      .i_awqos        (i_axi_awqos[p]),
      .i_wvalid       (i_axi_wvalid[p]),
      .o_wready       (o_axi_wready[p]),
      .i_wdata        (i_axi_wdata[p]),
      .i_wstrb        (i_axi_wstrb[p]),
      .i_wlast        (i_axi_wlast[p]),
      .o_bvalid       (o_axi_bvalid[p]),
      .i_bready       (i_axi_bready[p]),
      .o_bid          (o_axi_bid[p]),
      .o_bresp        (o_axi_bresp[p]),
      .i_arvalid      (i_axi_arvalid[p]),
      .o_arready      (o_axi_arready[p]),
      .i_arid         (i_axi_arid[p]),
      .i_araddr       (i_axi_araddr[p]),
      .i_arlen        (i_axi_arlen[p]),
      .i_arsize       (i_axi_arsize[p]),
      .i_arburst      (i_axi_arburst[p]),
      .i_arlock       (i_axi_arlock[p]),
      .i_arcache      (i_axi_arcache[p]),
      .i_arprot       (i_axi_arprot[p]),
      .i_arqos        (i_axi_arqos[p]),
      .o_ar_desc_valid(ar_desc_valid[p]),
      .i_ar_desc_ready(ar_desc_ready[p]),
      .o_ar_desc_id   (ar_desc_id[p]),
      .o_ar_desc      (ar_desc[p]),
      .o_rd_req_valid (rd_req_valid[p]),
      .i_rd_req_grant (rd_req_grant[p]),
      .o_rd_req       (rd_req[p]),
      .o_wr_req_valid (wr_req_valid[p]),
      .i_wr_req_grant (wr_req_grant[p]),
      .o_wr_req       (wr_req[p]),
      .o_wr_data      (wr_data[p]),
      .o_wr_mask      (wr_mask[p]),
      .i_wq_line      (wq_line),
      .i_wq_pending   (wq_pending),
      .i_bank_open    (bank_open),
      .i_bank_row     (bank_row)
    );
  end

  tmc_host_arb u_host_arb (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (cfg),
    .i_hold          (host_hold),
    .i_rd_req_valid  (rd_req_valid),
    .i_rd_req        (rd_req),
    .o_rd_req_grant  (rd_req_grant),
    .i_wr_req_valid  (wr_req_valid),
    .i_wr_req        (wr_req),
    .i_wr_data       (wr_data),
    .i_wr_mask       (wr_mask),
    .o_wr_req_grant  (wr_req_grant),
    .i_rob_slot_avail(slot_avail),
    .i_rob_slot      (slot),
    .i_rob_quota_ok  (quota_ok),
    .o_rob_alloc     (alloc),
    .o_rob_alloc_port(alloc_port),
    .o_rd_ins_valid  (rd_ins_valid),
    .o_rd_ins        (rd_ins),
    .i_rq_ready      (rq_ready),
    .o_wr_ins_valid  (wr_ins_valid),
    .o_wr_ins        (wr_ins),
    .o_wr_ins_data   (wr_ins_data),
    .o_wr_ins_mask   (wr_ins_mask),
    .i_wr_ins_ready  (wr_ins_ready)
  );

  for (genvar s = 0; s < NUM_SC; s++) begin : g_sc
    tmc_subch u_subch (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_cfg             (cfg),
      .i_tim             (tim),
      .i_rd_ins_valid    (rd_ins_valid[s]),
      .i_rd_ins          (rd_ins[s]),
      .o_rq_ready        (rq_ready[s]),
      .i_wr_ins_valid    (wr_ins_valid[s]),
      .i_wr_ins          (wr_ins[s]),
      .i_wr_ins_data     (wr_ins_data[s]),
      .i_wr_ins_mask     (wr_ins_mask[s]),
      .o_wr_ins_ready    (wr_ins_ready[s]),
      .o_wq_line         (wq_line[s]),
      .o_wq_pending      (wq_pending[s]),
      .o_bank_open       (bank_open[s]),
      .o_bank_row        (bank_row[s]),
      .o_hint_valid      (hint_valid[s]),
      .o_hint_slot       (hint_slot[s]),
      .o_ret_valid       (ret_valid[s]),
      .o_ret_slot        (ret_slot[s]),
      .o_ret_data        (ret_data[s]),
      .o_ret_err         (ret_err[s]),
      .o_fwd_valid       (fwd_valid[s]),
      .o_fwd_slot        (fwd_slot[s]),
      .o_fwd_data        (fwd_data[s]),
      .i_fwd_credit      (fwd_credit[s]),
      .o_err_valid       (err_valid[s]),
      .o_err_slot        (err_slot[s]),
      .i_err_ready       (err_ready[s]),
      .o_phy_cmd         (o_phy_cmd[s]),
      .o_phy_wdata       (o_phy_wdata[s]),
      .o_phy_wdata_en    (o_phy_wdata_en[s]),
      .i_phy_rdata       (i_phy_rdata[s]),
      .i_phy_rdata_valid (i_phy_rdata_valid[s]),
      .i_phy_alert       (i_phy_alert[s]),
      .o_alert           (sc_alert[s]),
      .o_status          (sc_status[s]),
      .i_ref_cfg         (ref_cfg),
      .i_prac_cfg        (prac_cfg),
      .i_temp_high       (temp_high_sync[s]),
      .i_pwr             (pwr[s]),
      .i_seq_maint       (seq_maint[s]),
      .i_seq_own         (seq_own[s]),
      .i_seq_yield       (seq_yield[s]),
      .o_seq_maint_ack   (seq_maint_ack[s]),
      .i_dram_reset      (dram_reset[s]),
      .i_seq_parked      (seq_parked),
      .o_ref_urgent      (ref_urgent[s]),
      .o_issue           (issue[s]),
      .o_wake            (wake[s]),
      .o_rank_pending    (rank_pending[s]),
      .o_idle            (idle[s]),
      .o_obligation      (obligation[s]),
      .o_quiet           (quiet[s]),
      .o_ref_floor       (ref_floor[s]),
      .o_debt_due        (debt_due[s]),
      .o_ts_window       (ts_window[s]),
      .o_srx_allowed     (srx_allowed[s]),
      .o_maint_status    (maint_status[s]),
      .o_mrr_valid       (mrr_valid[s]),
      .o_mrr_data        (mrr_data[s]),
      .o_ecc_valid       (ecc_valid[s]),
      .o_ecc_rec         (ecc_rec[s]),
      .i_scrub_rd_valid  (scrub_rd_valid[s]),
      .i_scrub_rd        (scrub_rd),
      .o_scrub_rd_ready  (scrub_rd_ready[s]),
      .o_scrub_ret_valid (scrub_ret_valid[s]),
      .o_scrub_ret_status(scrub_ret_status[s]),
      .o_scrub_ret_data  (scrub_ret_data[s]),
      .i_scrub_wr_valid  (scrub_wr_valid[s]),
      .i_scrub_wr        (scrub_wr),
      .i_scrub_wr_data   (scrub_wr_data),
      .o_scrub_wr_ready  (scrub_wr_ready[s]),
      .o_scrub_wr_drop   (scrub_wr_drop[s]),
      .o_wr_event_valid  (wr_event_valid[s]),
      .o_wr_event_line   (wr_event_line[s]),
      .o_settled         (settled[s])
    );
  end

  tmc_rob #(
    .ID_W(ID_W)
  ) u_rob (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_cfg          (cfg),
    .i_ar_desc_valid(ar_desc_valid),
    .o_ar_desc_ready(ar_desc_ready),
    .i_ar_desc_id   (ar_desc_id),
    .i_ar_desc      (ar_desc),
    .o_slot_avail   (slot_avail),
    .o_slot         (slot),
    .o_quota_ok     (quota_ok),
    .i_alloc        (alloc),
    .i_alloc_port   (alloc_port),
    .i_hint_valid   (hint_valid),
    .i_hint_slot    (hint_slot),
    .i_ret_valid    (ret_valid),
    .i_ret_slot     (ret_slot),
    .i_ret_data     (ret_data),
    .i_ret_err      (ret_err),
    .i_fwd_valid    (fwd_valid),
    .i_fwd_slot     (fwd_slot),
    .i_fwd_data     (fwd_data),
    .o_fwd_credit   (fwd_credit),
    .i_err_valid    (err_valid),
    .i_err_slot     (err_slot),
    .o_err_ready    (err_ready),
    .o_rvalid       (o_axi_rvalid),
    .i_rready       (i_axi_rready),
    .o_rid          (o_axi_rid),
    .o_rdata        (o_axi_rdata),
    .o_rresp        (o_axi_rresp),
    .o_rlast        (o_axi_rlast)
  );

endmodule
