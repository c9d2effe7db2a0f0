// Reload values of the timing engine, per derived delay and issue phase
//
// A command at phase p with a delay of d CK makes the next command legal from CK p + d of the
// issue cycle, which is p + d - 8 counted from the start of the following cycle. We compute that
// value for every delay and phase in two register stages from the active timing set, so that the
// issue path only selects it. A timing set change takes effect two cycles later.
module tmc_timing_table
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic              clk,
  // verilator lint_off UNUSEDSIGNAL
  // tREFI and the ABO window belong to the refresh engine and the PRAC manager
  input  tmc_timing_t       i_tim,
  // verilator lint_on UNUSEDSIGNAL
  output tmc_reload_t       o_reload,
  output tmc_reload_legal_t o_reload_legal
);

  typedef logic signed [DLY_W-1:0] delay_t;

  delay_t      [NUM_DELAYS-1:0] delay_nxt;
  delay_t      [NUM_DELAYS-1:0] delay_r;
  tmc_reload_t                  reload_nxt;
  tmc_reload_t                  reload_r;

  function automatic delay_t ck(logic [TIM_W-1:0] value);
    return delay_t'({1'b0, value});
  endfunction

  function automatic delay_t at_least_burst(logic [TIM_W-1:0] value);
    return (ck(value) > delay_t'(BURST_CK)) ? ck(value) : delay_t'(BURST_CK);
  endfunction

  // derived delays
  always_comb begin
    delay_t write_end;
    delay_t rtw_rank_bus;
    write_end = ck(i_tim.cwl) + delay_t'(BURST_CK);
    rtw_rank_bus = ((ck(i_tim.cl) + delay_t'(BURST_CK)) + ck(i_tim.t_rtrs)) - ck(i_tim.cwl);

    delay_nxt = '0;
    delay_nxt[DLY_RC] = ck(i_tim.t_rc);
    delay_nxt[DLY_RP] = ck(i_tim.t_rp);
    delay_nxt[DLY_RDA_ACT] = ck(i_tim.t_rtp) + ck(i_tim.t_rp);
    delay_nxt[DLY_WRA_ACT] = (write_end + ck(i_tim.t_wr)) + ck(i_tim.t_rp);
    delay_nxt[DLY_RFCSB] = ck(i_tim.t_rfcsb);
    delay_nxt[DLY_REFSBRD] = ck(i_tim.t_refsbrd);
    delay_nxt[DLY_RCD] = ck(i_tim.t_rcd);
    delay_nxt[DLY_RAS] = ck(i_tim.t_ras);
    delay_nxt[DLY_RTP] = ck(i_tim.t_rtp);
    delay_nxt[DLY_WR_PRE] = write_end + ck(i_tim.t_wr);
    delay_nxt[DLY_RRD_S] = ck(i_tim.t_rrd_s);
    delay_nxt[DLY_RRD_L] = ck(i_tim.t_rrd_l);
    delay_nxt[DLY_FAW] = ck(i_tim.t_faw);
    delay_nxt[DLY_CCD_S] = at_least_burst(i_tim.t_ccd_s);
    delay_nxt[DLY_CCD_L] = at_least_burst(i_tim.t_ccd_l);
    delay_nxt[DLY_CCD_L_WR] = at_least_burst(i_tim.t_ccd_l_wr);
    delay_nxt[DLY_WTR_S] = write_end + ck(i_tim.t_wtr_s);
    delay_nxt[DLY_WTR_L] = write_end + ck(i_tim.t_wtr_l);
    delay_nxt[DLY_RR_RANK] = delay_t'(BURST_CK) + ck(i_tim.t_rtrs);
    delay_nxt[DLY_WTR_RANK] = (write_end + ck(i_tim.t_rtrs)) - ck(i_tim.cl);
    delay_nxt[DLY_RTW] = ck(i_tim.t_rtw);
    delay_nxt[DLY_RTW_RANK] = (ck(i_tim.t_rtw) > rtw_rank_bus) ? ck(i_tim.t_rtw) : rtw_rank_bus;
    delay_nxt[DLY_MRD] = ck(i_tim.t_mrd);
    delay_nxt[DLY_MRR] = ck(i_tim.t_mrr);
    delay_nxt[DLY_MRW] = ck(i_tim.t_mrw);
    delay_nxt[DLY_XP] = ck(i_tim.t_xp);
    delay_nxt[DLY_XS] = ck(i_tim.t_xs);
    delay_nxt[DLY_CPDED] = ck(i_tim.t_cpded);
    delay_nxt[DLY_RFC] = ck(i_tim.t_rfc);
    delay_nxt[DLY_RFM] = ck(i_tim.t_rfm);
    delay_nxt[DLY_QUIET] = ck(i_tim.t_alert_quiet);
    delay_nxt[DLY_QUIET_RDA] = ck(i_tim.t_rtp) + ck(i_tim.t_alert_quiet);
    delay_nxt[DLY_QUIET_WRA] = (write_end + ck(i_tim.t_wr)) + ck(i_tim.t_alert_quiet);
    delay_nxt[DLY_RDPDEN] = ck(i_tim.t_rdpden);
    delay_nxt[DLY_WRPDEN] = ck(i_tim.t_wrpden);
  end

  // per-phase reload values, clamped at zero
  always_comb begin
    for (int k = 0; k < NUM_DELAYS; k++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        delay_t from_next_cycle;
        from_next_cycle  = delay_r[k] + delay_t'(p - NUM_PHASES);
        reload_nxt[k][p] = (from_next_cycle > 0) ? from_next_cycle[CNT_W-1:0] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_r  <= delay_nxt;
    reload_r <= reload_nxt;
  end

  always_comb begin
    for (int k = 0; k < NUM_DELAYS; k++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        o_reload_legal[k][p] = legal_of(reload_r[k][p]);
      end
    end
  end

  assign o_reload = reload_r;

`ifndef SYNTHESIS
  // the widest sum of four fields must still fit a timer
  a_reload_fits :
  assert property (@(posedge clk) delay_r[DLY_WRA_ACT] < delay_t'(1 << CNT_W)
    && delay_r[DLY_QUIET_WRA] < delay_t'(1 << CNT_W))
  else $error("reload value does not fit the timer width");
`endif

endmodule
