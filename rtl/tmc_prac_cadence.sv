// Timing-safe cadence: fixed RFMab and REFab slots counted from the cycle the mode is entered
//
// Cadence point k is ts_period * k cycles after entry, less one because our commands reach
// the pins a cycle after they issue. From ts_lead cycles before each point every rank is closed
// to ACT and column commands and gets one PREab. From the point on the sequence runs in slots
// of G = max(ceil(tRFM / 8), 3) cycles: slot j makes the j-th RFMab of rank r owed in its cycle
// r, and on every ts_ref_every-th point slot N makes the REFab of each rank owed. An Alert
// obligation can hold owed commands back, so the window stays closed after the last slot until
// every owed command has issued. Since only our own commands reach a rank inside the window,
// each request lands at phase 0 of its own cycle unless an obligation delays it.
module tmc_prac_cadence
  import tmc_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     i_two_ranks,
  input  logic                     i_enable,
  input  logic     [         15:0] i_period,
  input  logic     [         11:0] i_lead,
  input  logic     [          3:0] i_ref_every,
  input  logic     [          2:0] i_count,
  input  logic     [    TIM_W-1:0] i_t_rfm,
  input  tmc_pwr_e [MAX_RANKS-1:0] i_pwr,
  input  logic                     i_obligation,
  // commands of this cycle
  input  logic     [MAX_RANKS-1:0] i_prea,
  input  logic     [MAX_RANKS-1:0] i_rfm,
  input  logic     [MAX_RANKS-1:0] i_refab,
  output logic                     o_window,
  output logic                     o_ts_window,
  output logic                     o_srx_allowed,
  output logic                     o_req_valid_nxt,
  output tmc_cmd_e                 o_req_cmd_nxt,
  output logic     [   RANK_W-1:0] o_req_rank_nxt,
  output logic     [MAX_RANKS-1:0] o_wake
);

  localparam int SLOT_W = TIM_W - 2;
  localparam int RFM_OWED_W = 3;
  localparam int REF_OWED_W = 2;
  localparam int GRACE_W = 4;
  // counter value of the cycle before the first SRX decision of a point
  localparam int SRX_BEFORE_POINT = 3;

  logic                                     on_r;
  logic     [         15:0]                 until_r;
  logic     [         11:0]                 lead_at_r;
  logic                                     lead_r;
  logic                                     ahead_r;
  logic                                     seq_r;
  logic                                     tail_r;
  logic     [   SLOT_W-1:0]                 gap_r;
  logic     [   SLOT_W-1:0]                 seq_gap_r;
  logic     [   SLOT_W-1:0]                 slot_cyc_r;
  logic     [          2:0]                 slot_r;
  logic     [          2:0]                 count_r;
  logic     [  GRACE_W-1:0]                 grace_r;
  logic     [          3:0]                 ref_cnt_r;
  logic                                     ref_point_r;
  logic     [MAX_RANKS-1:0]                 pre_pend_r;
  logic     [MAX_RANKS-1:0][RFM_OWED_W-1:0] rfm_owed_r;
  logic     [MAX_RANKS-1:0][REF_OWED_W-1:0] ref_owed_r;
  logic     [MAX_RANKS-1:0]                 asleep_r;
  logic                                     srx_allowed_r;

  logic     [MAX_RANKS-1:0]                 ranks;
  logic     [   SLOT_W-1:0]                 rfm_cycles;
  logic     [MAX_RANKS-1:0]                 awake;
  logic                                     point;
  logic                                     lead_start;
  logic                                     ahead_next;
  logic                                     slot_cmd;
  logic                                     slot_last;
  logic                                     slot_end;
  logic     [  GRACE_W-1:0]                 grace_max;
  logic                                     give_up;
  logic                                     owed_left;
  logic                                     seq_end;
  logic     [          2:0]                 count;
  logic     [          3:0]                 ref_every;
  logic     [MAX_RANKS-1:0]                 pre_pend_nxt;
  logic     [MAX_RANKS-1:0][RFM_OWED_W-1:0] rfm_owed_nxt;
  logic     [MAX_RANKS-1:0][REF_OWED_W-1:0] ref_owed_nxt;
  logic     [MAX_RANKS-1:0]                 rfm_pend_nxt;
  logic     [MAX_RANKS-1:0]                 ref_pend_nxt;
  logic                                     req_valid_nxt;
  tmc_cmd_e                                 req_cmd_nxt;
  logic     [   RANK_W-1:0]                 req_rank_nxt;
  logic     [MAX_RANKS-1:0]                 asked_r;
  logic     [MAX_RANKS-1:0]                 ready;

  assign rfm_cycles = i_t_rfm[TIM_W-1:3] + SLOT_W'(i_t_rfm[2:0] != '0);
  assign ranks      = i_two_ranks ? 2'b11 : 2'b01;
  assign count      = i_count inside {3'd1, 3'd2} ? i_count : 3'd4;
  assign ref_every  = i_ref_every == '0 ? 4'd1 : i_ref_every;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      awake[r] = ranks[r] && i_pwr[r] == PWR_AWAKE;
    end
  end

  // cadence counter
  assign point      = on_r && until_r == '0;
  assign lead_start = on_r && until_r == {4'd0, lead_at_r};
  // A compare rather than an event, so that the flag stays up when the lead and the margin
  // reach back past the previous point.
  assign ahead_next = on_r && until_r <= {4'd0, lead_at_r} + 16'(TS_SEQ_AHEAD);

  // An SRX decided in the last two cycles before the point's decision is on the pins after
  // it, so the rank keeps its slots empty for the whole point and its tXS runs out before the
  // next lead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      srx_allowed_r <= 1'b1;
    end else begin
      srx_allowed_r <= !i_enable
        || (on_r && until_r inside {16'(SRX_BEFORE_POINT), 16'(SRX_BEFORE_POINT + 1)});
    end
  end

  // sequence slots, then the tail that waits for owed commands
  assign slot_cmd    = seq_r && !tail_r && slot_cyc_r < SLOT_W'(MAX_RANKS)
    && ranks[slot_cyc_r[RANK_W-1:0]];
  assign slot_last = slot_cyc_r == seq_gap_r - SLOT_W'(1);
  assign slot_end = seq_r && !tail_r && slot_r == count_r && slot_cyc_r == SLOT_W'(MAX_RANKS);
  assign grace_max = {count_r, 1'b0} + GRACE_W'(2);
  assign give_up = tail_r && grace_r == grace_max;
  assign seq_end = tail_r && (!owed_left || give_up);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_r        <= 1'b0;
      until_r     <= '0;
      lead_at_r   <= '0;
      lead_r      <= 1'b0;
      ahead_r     <= 1'b0;
      seq_r       <= 1'b0;
      tail_r      <= 1'b0;
      gap_r       <= SLOT_W'(2);
      seq_gap_r   <= SLOT_W'(MAX_RANKS + 1);
      slot_cyc_r  <= '0;
      slot_r      <= '0;
      count_r     <= 3'd4;
      grace_r     <= '0;
      ref_cnt_r   <= '0;
      ref_point_r <= 1'b0;
      asleep_r    <= '0;
    end else begin
      gap_r   <= rfm_cycles <= SLOT_W'(MAX_RANKS) ? SLOT_W'(MAX_RANKS + 1) : rfm_cycles;
      on_r    <= i_enable;
      ahead_r <= i_enable && ahead_next;
      if (!i_enable) begin
        lead_r <= 1'b0;
        seq_r  <= 1'b0;
        tail_r <= 1'b0;
      end else if (!on_r) begin
        until_r   <= i_period - 16'd2;
        lead_at_r <= i_lead;
        ref_cnt_r <= '0;
      end else begin
        until_r <= point ? i_period - 16'd1 : until_r - 16'd1;
        if (lead_start) begin
          lead_r <= 1'b1;
        end

        // The settings of a point are taken at the point, so a write during a sequence
        // applies from the next one.
        if (point) begin
          lead_r      <= 1'b0;
          lead_at_r   <= i_lead;
          seq_r       <= 1'b1;
          tail_r      <= 1'b0;
          seq_gap_r   <= gap_r;
          count_r     <= count;
          slot_cyc_r  <= '0;
          slot_r      <= '0;
          ref_point_r <= ref_cnt_r + 4'd1 >= ref_every;
          // A rank asleep now keeps its slots empty for the whole point, also once its SRX
          // has gone out.
          for (int r = 0; r < MAX_RANKS; r++) begin
            asleep_r[r] <= i_pwr[r] == PWR_SR;
          end
          ref_cnt_r <= ref_cnt_r + 4'd1 >= ref_every ? '0 : ref_cnt_r + 4'd1;
        end else if (seq_end) begin
          seq_r  <= 1'b0;
          tail_r <= 1'b0;
        end else if (seq_r) begin
          slot_cyc_r <= slot_last ? '0 : slot_cyc_r + SLOT_W'(1);
          if (slot_last && !tail_r) begin
            slot_r <= slot_r + 3'd1;
          end
          if (slot_end) begin
            tail_r  <= 1'b1;
            grace_r <= '0;
          end else if (i_obligation) begin
            grace_r <= '0;
          end else if (tail_r && slot_last) begin
            grace_r <= grace_r + GRACE_W'(1);
          end
        end
      end
    end
  end

  // Owed commands per rank. Any RFMab or REFab to the rank retires one that it owes. Whatever
  // is still owed when the window gives up is dropped, so that no drain request is left to
  // meet the traffic outside the window.
  always_comb begin
    pre_pend_nxt = pre_pend_r & ~i_prea;
    for (int r = 0; r < MAX_RANKS; r++) begin
      rfm_owed_nxt[r] = rfm_owed_r[r] - RFM_OWED_W'(i_rfm[r] && rfm_owed_r[r] != '0);
      ref_owed_nxt[r] = ref_owed_r[r] - REF_OWED_W'(i_refab[r] && ref_owed_r[r] != '0);
    end
    if (give_up) begin
      pre_pend_nxt = '0;
      rfm_owed_nxt = '0;
      ref_owed_nxt = '0;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (lead_start && ranks[r]) begin
        pre_pend_nxt[r] = 1'b1;
      end
      if (slot_cmd && int'(slot_cyc_r) == r && !asleep_r[r]) begin
        if (slot_r < count_r) begin
          if (rfm_owed_nxt[r] != '1) begin
            rfm_owed_nxt[r] = rfm_owed_nxt[r] + RFM_OWED_W'(1);
          end
        end else if (ref_point_r && ref_owed_nxt[r] != '1) begin
          ref_owed_nxt[r] = ref_owed_nxt[r] + REF_OWED_W'(1);
        end
      end
      if (!i_enable || i_pwr[r] == PWR_SR) begin
        pre_pend_nxt[r] = 1'b0;
        rfm_owed_nxt[r] = '0;
        ref_owed_nxt[r] = '0;
      end
      rfm_pend_nxt[r] = rfm_owed_nxt[r] != '0;
      ref_pend_nxt[r] = ref_owed_nxt[r] != '0;
    end
    owed_left = |{rfm_pend_nxt, ref_pend_nxt};
  end

  // One request at a time: precharge, then RFMab, then REFab, lower rank first. The rank asked
  // in the previous cycle waits, because we see its command only a cycle after it issues, and
  // the next rank takes its own slot cycle meanwhile.
  assign ready = awake & ~asked_r;

  always_comb begin
    req_valid_nxt = 1'b0;
    req_cmd_nxt   = CMD_RFMAB;
    req_rank_nxt  = '0;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (ref_pend_nxt[r] && ready[r]) begin
        req_valid_nxt = 1'b1;
        req_cmd_nxt   = CMD_REFAB;
        req_rank_nxt  = RANK_W'(r);
      end
    end
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (rfm_pend_nxt[r] && ready[r]) begin
        req_valid_nxt = 1'b1;
        req_cmd_nxt   = CMD_RFMAB;
        req_rank_nxt  = RANK_W'(r);
      end
    end
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (pre_pend_nxt[r] && ready[r]) begin
        req_valid_nxt = 1'b1;
        req_cmd_nxt   = CMD_PREAB;
        req_rank_nxt  = RANK_W'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_pend_r <= '0;
      rfm_owed_r <= '0;
      ref_owed_r <= '0;
      asked_r    <= '0;
    end else begin
      pre_pend_r <= pre_pend_nxt;
      rfm_owed_r <= rfm_owed_nxt;
      ref_owed_r <= ref_owed_nxt;
      asked_r    <= req_valid_nxt ? MAX_RANKS'(1) << req_rank_nxt : '0;
    end
  end

  // The window drops in the cycle that sees the last owed command, so the gates, registered
  // once more in the manager, open a cycle after that command is on the pins.
  assign o_window        = i_enable && (lead_r || (seq_r && !seq_end));
  assign o_ts_window     = ahead_r || lead_r || seq_r;
  assign o_srx_allowed   = srx_allowed_r;
  assign o_req_valid_nxt = req_valid_nxt;
  assign o_req_cmd_nxt   = req_cmd_nxt;
  assign o_req_rank_nxt  = req_rank_nxt;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      o_wake[r] = (lead_r || seq_r) && ranks[r] && i_pwr[r] == PWR_PD;
    end
  end

`ifndef SYNTHESIS
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_r && slot_r > count_r))
  else $error("cadence slot past the sequence");

  a_request_in_mode :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_valid_nxt && !i_enable))
  else $error("cadence request outside timing-safe mode");

  a_tail_after_slots :
  assert property (@(posedge clk) disable iff (!rst_n) tail_r |-> seq_r && slot_r == count_r)
  else $error("cadence tail outside its sequence");
`endif

endmodule
