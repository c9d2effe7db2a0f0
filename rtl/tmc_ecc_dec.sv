// RS(10,8) decoder for one burst in two stages: syndromes, then locate and correct
//
// Stage 1 splits the burst into its eight codewords by device width and registers the data
// symbols with both syndromes of each codeword. Stage 2 tests every symbol position against the
// syndrome ratio with constant multipliers, so no division or inverse table is needed, and
// corrects with S1 scaled by the inverse position weight. The DRAM address rides along for the
// error log, which also gets the first codeword in error with its syndrome pair and device.
module tmc_ecc_dec
  import tmc_pkg::*;
  import tmc_ecc_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  // only ecc_en and dev_x8 are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_cfg_t                      i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          i_valid,
  input  tmc_tag_t                      i_tag,
  input  tmc_daddr_t                    i_addr,
  input  logic            [BURST_W-1:0] i_burst,
  input  logic                          i_fenced,
  // stage 1
  output logic                          o_hint_valid,
  output tmc_tag_t                      o_hint_tag,
  // stage 2
  output logic                          o_valid,
  output tmc_tag_t                      o_tag,
  output tmc_daddr_t                    o_addr,
  output logic            [ LINE_W-1:0] o_data,
  output tmc_ecc_status_e               o_status,
  output logic            [        2:0] o_codeword,
  output logic            [2*SYM_W-1:0] o_syndrome,
  output logic            [        3:0] o_device
);

  // stage 1
  tmc_cw_burst_t                                               rx_cw;
  tmc_cw_data_t                                                data_nxt;
  tmc_cw_data_t                                                data_r;
  tmc_syn_t        [ NUM_CW-1:0]                               syn_nxt;
  tmc_syn_t        [ NUM_CW-1:0]                               syn_r;
  logic                                                        s1_valid_r;
  tmc_tag_t                                                    s1_tag_r;
  tmc_daddr_t                                                  s1_addr_r;
  logic                                                        s1_fenced_r;
  logic                                                        s1_ecc_en_r;
  logic                                                        s1_x8_r;

  // stage 2
  logic            [ NUM_CW-1:0]                               cw_error;
  logic            [ NUM_CW-1:0][      CW_SYMS-1:0]            cw_loc;
  logic            [ NUM_CW-1:0]                               cw_ue;
  logic            [ NUM_CW-1:0]                               cw_poison;
  logic            [CW_SYMS-1:0]                               loc_union;
  logic                                                        burst_ue;
  logic                                                        burst_poison;
  logic                                                        apply_fix;
  logic            [ NUM_CW-1:0][NUM_DATA_SYMS-1:0][SYM_W-1:0] fix;
  tmc_cw_data_t                                                data_fixed;
  tmc_ecc_status_e                                             status_nxt;
  logic            [  DEV_W-1:0]                               device_nxt;
  logic            [ NUM_CW-1:0][NUM_DATA_SYMS-1:0][SYM_W-1:0] magnitude;
  logic            [        2:0]                               first_cw;

  // syndromes
  assign rx_cw = burst_to_cw(i_burst, i_cfg.dev_x8);

  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      data_nxt[k] = rx_cw[k][NUM_DATA_SYMS-1:0];
      syn_nxt[k]  = rs_syndrome(rx_cw[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid;
  end

  always_ff @(posedge clk) begin
    if (i_valid) begin
      s1_tag_r    <= i_tag;
      s1_addr_r   <= i_addr;
      s1_fenced_r <= i_fenced;
      s1_ecc_en_r <= i_cfg.ecc_en;
      s1_x8_r     <= i_cfg.dev_x8;
      data_r      <= data_nxt;
      syn_r       <= syn_nxt;
    end
  end

  // locate: an error of value e in symbol i gives S1 = e * alpha^(9-i) and S2 = S1 * alpha^(9-i)
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      cw_error[k]  = syn_r[k] != '0;
      cw_poison[k] = syn_r[k] == POISON_SYN;
      for (int i = 0; i < CW_SYMS; i++) begin
        cw_loc[k][i] = cw_error[k] && syn_r[k].s2 == gf_mul(syn_r[k].s1, ALPHA_POW[CW_SYMS-1-i]);
      end
      for (int i = 0; i < NUM_DATA_SYMS; i++) begin
        magnitude[k][i] = gf_mul(syn_r[k].s1, ALPHA_POW[255-(CW_SYMS-1-i)]);
      end
      cw_ue[k] = cw_error[k] && !(|cw_loc[k]);
    end
  end

  // burst verdict
  always_comb begin
    loc_union = '0;
    for (int k = 0; k < NUM_CW; k++) loc_union |= cw_loc[k];
  end

  assign burst_poison = &cw_poison;
  assign burst_ue     = (|cw_ue) || (!s1_x8_r && (loc_union & (loc_union - 1'b1)) != '0);
  assign apply_fix    = s1_ecc_en_r && !s1_fenced_r && !burst_ue;

  // correct
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      for (int i = 0; i < NUM_DATA_SYMS; i++) begin
        fix[k][i]        = (apply_fix && cw_loc[k][i]) ? magnitude[k][i] : '0;
        data_fixed[k][i] = s1_fenced_r ? '0 : data_r[k][i] ^ fix[k][i];
      end
    end
  end

  // device of the first codeword in error, for the log
  always_comb begin
    device_nxt = '0;
    for (int k = NUM_CW - 1; k >= 0; k--) begin
      if (cw_error[k]) begin
        device_nxt = DEV_NONE;
        for (int i = 0; i < CW_SYMS; i++) begin
          if (cw_loc[k][i]) device_nxt = s1_x8_r ? DEV_W'(i / 2) : DEV_W'(i);
        end
      end
    end
  end

  // stage 2 registers
  logic                         s2_valid_r;
  tmc_tag_t                     s2_tag_r;
  tmc_daddr_t                   s2_addr_r;
  logic            [LINE_W-1:0] s2_data_r;
  tmc_ecc_status_e              s2_status_r;
  logic            [       2:0] s2_cw_r;
  tmc_syn_t                     s2_syn_r;
  logic            [ DEV_W-1:0] s2_device_r;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_comb begin
    if (s1_fenced_r) status_nxt = ECC_FENCED;
    else if (!s1_ecc_en_r) status_nxt = ECC_OK;
    else if (burst_poison) status_nxt = ECC_POISON;
    else if (burst_ue) status_nxt = ECC_UE;
    else if (|cw_error) status_nxt = ECC_CE;
    else status_nxt = ECC_OK;
  end

  // first codeword in error
  always_comb begin
    first_cw = '0;
    for (int k = NUM_CW - 1; k >= 0; k--) begin
      if (cw_error[k]) first_cw = 3'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_r) begin
      s2_tag_r    <= s1_tag_r;
      s2_addr_r   <= s1_addr_r;
      s2_data_r   <= data_fixed;
      s2_status_r <= status_nxt;
      s2_cw_r     <= (s1_ecc_en_r && !s1_fenced_r) ? first_cw : '0;
      s2_syn_r    <= (s1_ecc_en_r && !s1_fenced_r) ? syn_r[first_cw] : '0;
      s2_device_r <= (s1_ecc_en_r && !s1_fenced_r) ? device_nxt : '0;
    end
  end

  // outputs
  assign o_hint_valid = s1_valid_r;
  assign o_hint_tag   = s1_tag_r;
  assign o_valid      = s2_valid_r;
  assign o_tag        = s2_tag_r;
  assign o_addr       = s2_addr_r;
  assign o_data       = s2_data_r;
  assign o_status     = s2_status_r;
  assign o_codeword   = s2_cw_r;
  assign o_syndrome   = s2_syn_r;
  assign o_device     = s2_device_r;

`ifndef SYNTHESIS
  a_hint_then_valid :
  assert property (@(posedge clk) disable iff (!rst_n) o_hint_valid |=> o_valid)
  else $error("decoded burst lost between stages");

  a_tag_follows :
  assert property (@(posedge clk) disable iff (!rst_n) o_hint_valid |=> o_tag == $past(o_hint_tag))
  else $error("tag changed between stages");

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> !$isunknown(o_status))
  else $error("decoder status unknown");

  a_fenced_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_valid && o_status == ECC_FENCED |-> o_data == '0 && o_syndrome == '0 && o_codeword == '0)
  else $error("fenced burst carries data");

  for (genvar k = 0; k < NUM_CW; k++) begin : g_cw
    a_one_location :
    assert property (@(posedge clk) disable iff (!rst_n) s1_valid_r |-> $onehot0(cw_loc[k]))
    else $error("codeword located to two symbols");
  end

  a_poison_unlocatable :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_r && burst_poison |-> burst_ue)
  else $error("poison pattern located to a symbol");
`endif

endmodule
