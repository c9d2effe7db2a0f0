// Derived delays of the timing engine, split for the per-slot phase add
//
// A command at phase p with a delay of d CK makes the next command legal from CK p + d of its
// issue cycle. The engine sees the command a cycle after it issues, so its timers load
// p + d - 16, counted from the start of the cycle after the one in which they see it. The issue
// stage covers the cycle in between with p + d - 8. We register the timing set, then both
// forms of every derived delay, so a timing set change takes effect two cycles later. The cycle
// part and its flags come from those registers for both carries of the phase add, which leaves
// only a three-bit add on the command's path.
module tmc_timing_table
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic        clk,
  // verilator lint_off UNUSEDSIGNAL
  // tREFI and the ABO window belong to the refresh engine and the PRAC manager
  input  tmc_timing_t i_tim,
  // verilator lint_on UNUSEDSIGNAL
  output tmc_delay_t  o_delay     [NUM_DELAYS],
  output tmc_delay_t  o_delay_next[NUM_DELAYS]
);

  typedef logic signed [DLY_W-1:0] delay_t;
  typedef logic signed [DLY_W-PHASE_W-1:0] cycles_t;

  // verilator lint_off UNUSEDSIGNAL
  tmc_timing_t tim_r;
  // verilator lint_on UNUSEDSIGNAL
  delay_t      delay_nxt[NUM_DELAYS];
  delay_t      early_nxt[NUM_DELAYS];
  delay_t      early_r  [NUM_DELAYS];
  delay_t      late_r   [NUM_DELAYS];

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
    delay_t quiet;
    write_end = ck(tim_r.cwl) + delay_t'(BURST_CK);
    quiet = ck(tim_r.t_alert_quiet) + delay_t'(ALERT_CTRL_CK);
    rtw_rank_bus = ((ck(tim_r.cl) + delay_t'(BURST_CK)) + ck(tim_r.t_rtrs)) - ck(tim_r.cwl);

    delay_nxt = '{default: '0};
    delay_nxt[DLY_RC] = ck(tim_r.t_rc);
    delay_nxt[DLY_RP] = ck(tim_r.t_rp);
    delay_nxt[DLY_RDA_ACT] = ck(tim_r.t_rtp) + ck(tim_r.t_rp);
    delay_nxt[DLY_WRA_ACT] = (write_end + ck(tim_r.t_wr)) + ck(tim_r.t_rp);
    delay_nxt[DLY_RFCSB] = ck(tim_r.t_rfcsb);
    delay_nxt[DLY_REFSBRD] = ck(tim_r.t_refsbrd);
    delay_nxt[DLY_RCD] = ck(tim_r.t_rcd);
    delay_nxt[DLY_RAS] = ck(tim_r.t_ras);
    delay_nxt[DLY_RTP] = ck(tim_r.t_rtp);
    delay_nxt[DLY_WR_PRE] = write_end + ck(tim_r.t_wr);
    delay_nxt[DLY_RRD_S] = ck(tim_r.t_rrd_s);
    delay_nxt[DLY_RRD_L] = ck(tim_r.t_rrd_l);
    delay_nxt[DLY_FAW] = ck(tim_r.t_faw);
    delay_nxt[DLY_CCD_S] = at_least_burst(tim_r.t_ccd_s);
    delay_nxt[DLY_CCD_L] = at_least_burst(tim_r.t_ccd_l);
    delay_nxt[DLY_CCD_L_WR] = at_least_burst(tim_r.t_ccd_l_wr);
    delay_nxt[DLY_WTR_S] = write_end + ck(tim_r.t_wtr_s);
    delay_nxt[DLY_WTR_L] = write_end + ck(tim_r.t_wtr_l);
    delay_nxt[DLY_RR_RANK] = delay_t'(BURST_CK) + ck(tim_r.t_rtrs);
    delay_nxt[DLY_WTR_RANK] = (write_end + ck(tim_r.t_rtrs)) - ck(tim_r.cl);
    delay_nxt[DLY_RTW] = ck(tim_r.t_rtw);
    delay_nxt[DLY_RTW_RANK] = (ck(tim_r.t_rtw) > rtw_rank_bus) ? ck(tim_r.t_rtw) : rtw_rank_bus;
    delay_nxt[DLY_MRD] = ck(tim_r.t_mrd);
    delay_nxt[DLY_MRR] = ck(tim_r.t_mrr);
    delay_nxt[DLY_MRW] = ck(tim_r.t_mrw);
    delay_nxt[DLY_XP] = ck(tim_r.t_xp);
    delay_nxt[DLY_XS] = ck(tim_r.t_xs);
    delay_nxt[DLY_CPDED] = ck(tim_r.t_cpded);
    delay_nxt[DLY_RFC] = ck(tim_r.t_rfc);
    delay_nxt[DLY_RFM] = ck(tim_r.t_rfm);
    delay_nxt[DLY_QUIET] = quiet;
    delay_nxt[DLY_QUIET_RDA] = ck(tim_r.t_rtp) + quiet;
    delay_nxt[DLY_QUIET_WRA] = (write_end + ck(tim_r.t_wr)) + quiet;
    delay_nxt[DLY_RDPDEN] = ck(tim_r.t_rdpden);
    delay_nxt[DLY_WRPDEN] = ck(tim_r.t_wrpden);

    /*verilator unroll_disable*/
    for (int k = 0; k < NUM_DELAYS; k++) begin
      early_nxt[k] = delay_nxt[k] - delay_t'(NUM_PHASES);
    end
  end

  always_ff @(posedge clk) begin
    tim_r <= i_tim;
    /*verilator unroll_disable*/
    for (int k = 0; k < NUM_DELAYS; k++) begin
      early_r[k] <= early_nxt[k];
      late_r[k]  <= early_nxt[k] - delay_t'(NUM_PHASES);
    end
  end

  // cycle part and flags for a phase add without and with carry
  function automatic tmc_delay_t split(delay_t early);
    tmc_delay_t split_delay;
    cycles_t    cycles;
    cycles_t    cycles_carry;
    cycles                   = cycles_t'(early >>> PHASE_W);
    cycles_carry             = cycles + cycles_t'(1);
    split_delay.cycles       = cycles[CYC_W-1:0];
    split_delay.cycles_carry = cycles_carry[CYC_W-1:0];
    split_delay.ck           = early[PHASE_W-1:0];
    split_delay.neg          = cycles < 0;
    split_delay.neg_carry    = cycles_carry < 0;
    split_delay.zero         = cycles == '0;
    split_delay.zero_carry   = cycles_carry == '0;
    split_delay.soon         = cycles <= cycles_t'(2);
    split_delay.soon_carry   = cycles_carry <= cycles_t'(2);
    return split_delay;
  endfunction

  always_comb begin
    /*verilator unroll_disable*/
    for (int k = 0; k < NUM_DELAYS; k++) begin
      o_delay[k]      = split(late_r[k]);
      o_delay_next[k] = split(early_r[k]);
    end
  end

`ifndef SYNTHESIS
  // the widest sum of four fields must still fit a timer
  a_reload_fits :
  assert property (@(posedge clk) early_r[DLY_WRA_ACT] + delay_t'(NUM_PHASES) < delay_t'(1 << CNT_W)
    && early_r[DLY_QUIET_WRA] + delay_t'(NUM_PHASES) < delay_t'(1 << CNT_W))
  else $error("reload value does not fit the timer width");
`endif

endmodule
