// Rolling activation counts per bank for devices without PRAC
//
// Every bank has its own counter, so an ACT, RFMab or REF updates it in place and the threshold
// flags are registered next-state compares. The per-rank request is the OR of that rank's
// initial-threshold flags, registered, so the counters stay off the request path.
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
  logic [MAX_RANKS-1:0][RAA_W-1:0] amount;
  logic [NUM_BANKS-1:0][  RAA_W:0] diff;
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

  // One subtractor per bank: the amount is chosen per rank, because a rank sees at most one
  // RFMab or REF per cycle.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      amount[r] = rfm[r*BANKS_PER_RANK] ? i_rfm_dec : i_ref_dec;
    end
  end

  // counters and flags
  always_comb begin
    need_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      count_nxt[b] = count_r[b];
      diff[b]      = {1'b0, count_r[b]} - {1'b0, amount[b/BANKS_PER_RANK]};
      if (act[b]) begin
        count_nxt[b] = count_r[b] == RAA_MAX ? RAA_MAX : count_r[b] + RAA_W'(1);
      end else if (rfm[b] || refresh[b]) begin
        count_nxt[b] = diff[b][RAA_W] ? '0 : diff[b][RAA_W-1:0];
      end
      if (!i_enable) begin
        count_nxt[b] = '0;
      end
      need_nxt[b/BANKS_PER_RANK] |= i_enable && count_nxt[b] >= i_imt;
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
        block_r[b] <= i_enable && count_nxt[b] >= i_mmt;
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
