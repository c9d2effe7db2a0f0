// tmc_regs under the APB rule that every access phase follows a setup phase, for the mutant
// equivalence check
module equiv_regs
  import tmc_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               i_psel,
  input  logic                               i_penable,
  input  logic                               i_pwrite,
  input  logic              [APB_ADDR_W-1:0] i_paddr,
  input  logic              [          31:0] i_pwdata,
  input  logic              [           3:0] i_pstrb,
  input  logic              [           2:0] i_pprot,
  output logic                               o_pready,
  output logic              [          31:0] o_prdata,
  output logic                               o_pslverr,
  output tmc_cfg_t                           o_cfg,
  output tmc_timing_t                        o_tim,
  output tmc_ref_cfg_t                       o_ref_cfg,
  output tmc_prac_cfg_t                      o_prac_cfg,
  output tmc_ras_cfg_t                       o_ras_cfg,
  output logic              [    NUM_SC-1:0] o_ras_clear,
  output tmc_seq_cfg_t                       o_seq_cfg,
  output tmc_seq_instr_t    [ SEQ_DEPTH-1:0] o_seq_prog,
  input  logic                               i_tim_copy,
  input  tmc_sc_status_t    [    NUM_SC-1:0] i_sc_status,
  input  logic              [    NUM_SC-1:0] i_phy_ready,
  input  logic              [    NUM_SC-1:0] i_temp_high,
  input  tmc_maint_status_t [    NUM_SC-1:0] i_maint_status,
  input  tmc_ras_status_t   [    NUM_SC-1:0] i_ras_status,
  input  tmc_seq_status_t                    i_seq_status,
  output logic              [    NUM_SC-1:0] o_dram_reset_n,
  output logic                               o_irq
);

  logic setup_prev_r = 1'b0;
  logic penable;

  // The rule is built into the inputs rather than assumed, because the equivalence passes take
  // no assumptions. PENABLE with PSEL reaches the block only in the cycle after one with PSEL
  // high and PENABLE low, and every legal APB sequence passes unchanged. The flag depends on
  // the previous inputs alone, so that both copies agree on it two cycles into any trace.
  assign penable = i_penable && (setup_prev_r || !i_psel);

  always_ff @(posedge clk) setup_prev_r <= i_psel && !i_penable;

  tmc_regs u_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_psel        (i_psel),
    .i_penable     (penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_pready      (o_pready),
    .o_prdata      (o_prdata),
    .o_pslverr     (o_pslverr),
    .o_cfg         (o_cfg),
    .o_tim         (o_tim),
    .o_ref_cfg     (o_ref_cfg),
    .o_prac_cfg    (o_prac_cfg),
    .o_ras_cfg     (o_ras_cfg),
    .o_ras_clear   (o_ras_clear),
    .o_seq_cfg     (o_seq_cfg),
    .o_seq_prog    (o_seq_prog),
    .i_tim_copy    (i_tim_copy),
    .i_sc_status   (i_sc_status),
    .i_phy_ready   (i_phy_ready),
    .i_temp_high   (i_temp_high),
    .i_maint_status(i_maint_status),
    .i_ras_status  (i_ras_status),
    .i_seq_status  (i_seq_status),
    .o_dram_reset_n(o_dram_reset_n),
    .o_irq         (o_irq)
  );

endmodule
