// Rolling activation counts per bank for devices without PRAC
//
// Every bank has its own counter, so an ACT, RFMab or REF updates it in place and the threshold
// flags are registered next-state compares. The per-rank request is the OR of that rank's
// initial-threshold flags, registered, so the counters stay off the request path. Both flags
// are compared ahead for every command a bank can see, so the command slots only select among
// them.
module tmc_prac_raa
  import tmc_pkg::*;
#(
  parameter int RAA_W = 11
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       i_enable,
  input  logic       [    RAA_W-1:0] i_imt,
  input  logic       [    RAA_W-1:0] i_mmt,
  input  logic       [    RAA_W-1:0] i_rfm_dec,
  input  logic       [    RAA_W-1:0] i_ref_dec,
  input  tmc_issue_t [NUM_SLOTS-1:0] i_issue,
  output logic       [MAX_RANKS-1:0] o_need,
  output logic       [NUM_BANKS-1:0] o_act_block,
  output logic                       o_rfm_event
);

  localparam logic [RAA_W-1:0] RAA_MAX = '1;

  logic [NUM_BANKS-1:0][RAA_W-1:0] count_r;
  logic [NUM_BANKS-1:0][RAA_W-1:0] count_nxt;
  logic [NUM_BANKS-1:0]            act;
  logic [NUM_BANKS-1:0]            rfm;
  logic [NUM_BANKS-1:0]            refresh;
  logic [NUM_BANKS-1:0][RAA_W-1:0] count_up;
  logic [MAX_RANKS-1:0][RAA_W-1:0] amount;
  logic [NUM_BANKS-1:0][  RAA_W:0] diff;
  logic [    RAA_W-1:0]            imt_below;
  logic [    RAA_W-1:0]            mmt_below;
  logic [      RAA_W:0]            imt_rfm;
  logic [      RAA_W:0]            imt_ref;
  logic [      RAA_W:0]            mmt_rfm;
  logic [      RAA_W:0]            mmt_ref;
  logic [NUM_BANKS-1:0]            imt_keep;
  logic [NUM_BANKS-1:0]            imt_up;
  logic [NUM_BANKS-1:0]            imt_down_rfm;
  logic [NUM_BANKS-1:0]            imt_down_ref;
  logic [NUM_BANKS-1:0]            mmt_keep;
  logic [NUM_BANKS-1:0]            mmt_up;
  logic [NUM_BANKS-1:0]            mmt_down_rfm;
  logic [NUM_BANKS-1:0]            mmt_down_ref;
  logic [NUM_BANKS-1:0]            imt_nxt;
  logic [NUM_BANKS-1:0]            mmt_nxt;
  logic [MAX_RANKS-1:0]            need_nxt;
  logic [MAX_RANKS-1:0]            need_r;
  logic [NUM_BANKS-1:0]            block_r;
  logic                            rfm_event_r;

  // commands per bank
  always_comb begin
    act     = '0;
    rfm     = '0;
    refresh = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_issue[s].cmd.valid && i_issue[s].cmd.rank == RANK_W'(b / BANKS_PER_RANK)) begin
          unique case (i_issue[s].cmd.cmd)
            CMD_ACT:
            act[b] |= {i_issue[s].cmd.bg, i_issue[s].cmd.ba} ==
              (BANK_IDX_W-RANK_W)'(b % BANKS_PER_RANK);
            CMD_RFMAB: rfm[b] = 1'b1;
            CMD_REFAB: refresh[b] = 1'b1;
            CMD_REFSB: refresh[b] |= i_issue[s].cmd.ba == BA_W'(b % (1 << BA_W));
            default: ;
          endcase
        end
      end
    end
  end

  // Thresholds by command. An ACT takes a count to T or above when it was at T - 1 or above,
  // and a decrement d when it was at T + d or above. A zero threshold holds for every count.
  assign imt_below = i_imt - RAA_W'(1);
  assign mmt_below = i_mmt - RAA_W'(1);
  assign imt_rfm   = i_imt == '0 ? '0 : {1'b0, i_imt} + {1'b0, i_rfm_dec};
  assign imt_ref   = i_imt == '0 ? '0 : {1'b0, i_imt} + {1'b0, i_ref_dec};
  assign mmt_rfm   = i_mmt == '0 ? '0 : {1'b0, i_mmt} + {1'b0, i_rfm_dec};
  assign mmt_ref   = i_mmt == '0 ? '0 : {1'b0, i_mmt} + {1'b0, i_ref_dec};

  // next counts and flags for every command
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      count_up[b]     = count_r[b] == RAA_MAX ? RAA_MAX : count_r[b] + RAA_W'(1);
      imt_keep[b]     = count_r[b] >= i_imt;
      imt_up[b]       = imt_keep[b] || count_r[b] == imt_below;
      imt_down_rfm[b] = {1'b0, count_r[b]} >= imt_rfm;
      imt_down_ref[b] = {1'b0, count_r[b]} >= imt_ref;
      mmt_keep[b]     = count_r[b] >= i_mmt;
      mmt_up[b]       = mmt_keep[b] || count_r[b] == mmt_below;
      mmt_down_rfm[b] = {1'b0, count_r[b]} >= mmt_rfm;
      mmt_down_ref[b] = {1'b0, count_r[b]} >= mmt_ref;
    end
  end

  // One subtractor per bank: the amount is chosen per rank, because a rank sees at most one
  // RFMab or REF per cycle.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      amount[r] = rfm[r*BANKS_PER_RANK] ? i_rfm_dec : i_ref_dec;
    end
  end

  // selection by the commands of this cycle
  always_comb begin
    need_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      diff[b] = {1'b0, count_r[b]} - {1'b0, amount[b/BANKS_PER_RANK]};
      if (act[b]) begin
        count_nxt[b] = count_up[b];
        imt_nxt[b]   = imt_up[b];
        mmt_nxt[b]   = mmt_up[b];
      end else if (rfm[b] || refresh[b]) begin
        count_nxt[b] = diff[b][RAA_W] ? '0 : diff[b][RAA_W-1:0];
        imt_nxt[b]   = rfm[b] ? imt_down_rfm[b] : imt_down_ref[b];
        mmt_nxt[b]   = rfm[b] ? mmt_down_rfm[b] : mmt_down_ref[b];
      end else begin
        count_nxt[b] = count_r[b];
        imt_nxt[b]   = imt_keep[b];
        mmt_nxt[b]   = mmt_keep[b];
      end
      if (!i_enable) begin
        count_nxt[b] = '0;
      end
      need_nxt[b/BANKS_PER_RANK] |= i_enable && imt_nxt[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r     <= '0;
      need_r      <= '0;
      block_r     <= '0;
      rfm_event_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      need_r  <= need_nxt;
      for (int b = 0; b < NUM_BANKS; b++) begin
        block_r[b] <= i_enable && mmt_nxt[b];
      end
      rfm_event_r <= 1'b0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (need_r[r] && rfm[r*BANKS_PER_RANK]) begin
          rfm_event_r <= 1'b1;
        end
      end
    end
  end

  assign o_need      = need_r;
  assign o_act_block = block_r;
  assign o_rfm_event = rfm_event_r;

`ifndef SYNTHESIS
  a_block_at_max :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_enable && |(act & block_r)))
  else $error("ACT to a bank at the maximum RAA threshold");
`endif

endmodule
