// Testbench timing model: earliest legal CK per bank, bank group and rank, as phase masks
module tb_sched_timing
  import tmc_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  tmc_timing_t                          i_tim,
  input  tmc_issue_t [NUM_SLOTS-1:0]           i_issue,
  input  int                                   i_jitter_pct,
  output logic [NUM_BANKS-1:0][NUM_PHASES-1:0] o_act_mask,
  output logic [NUM_BANKS-1:0][NUM_PHASES-1:0] o_rd_mask,
  output logic [NUM_BANKS-1:0][NUM_PHASES-1:0] o_wr_mask,
  output logic [NUM_BANKS-1:0][NUM_PHASES-1:0] o_pre_mask,
  output tmc_rank_mask_t [MAX_RANKS-1:0]       o_rank_mask,
  output logic [NUM_PHASES-1:0]                o_ca_mask,
  output logic [NUM_BANKS-1:0]                 o_act_soon,
  output logic [NUM_BANKS-1:0]                 o_rd_soon,
  output logic [NUM_BANKS-1:0]                 o_wr_soon,
  output logic [NUM_BANKS-1:0]                 o_pre_soon
);

  localparam int BGS = 1 << BG_W;
  localparam int BAS = 1 << BA_W;

  longint cycle;
  longint act_at[NUM_BANKS];
  longint rd_at[NUM_BANKS];
  longint wr_at[NUM_BANKS];
  longint pre_at[NUM_BANKS];
  longint bg_act_at[MAX_RANKS][BGS];
  longint bg_rd_at[MAX_RANKS][BGS];
  longint bg_wr_at[MAX_RANKS][BGS];
  longint rank_act_at[MAX_RANKS];
  // the tRRD_S and tFAW parts of rank_act_at, kept apart to tell which one holds an ACT back
  longint rank_rrd_at[MAX_RANKS];
  longint rank_faw_at[MAX_RANKS];
  longint rank_rd_at[MAX_RANKS];
  longint rank_wr_at[MAX_RANKS];
  longint rank_ref_at[MAX_RANKS];
  longint faw[MAX_RANKS][$];
  logic   spill;

  // Random holes in the masks exercise the stage 3 re-check; the soon vectors stay as they are.
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] hole_act;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] hole_rd;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] hole_wr;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] hole_pre;

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic logic [NUM_PHASES-1:0] legal(longint at, longint c);
    logic [NUM_PHASES-1:0] m;
    for (int p = 0; p < NUM_PHASES; p++) begin
      m[p] = 8 * c + p >= at;
    end
    return m;
  endfunction

  function automatic logic [NUM_PHASES-1:0] jitter(logic [NUM_PHASES-1:0] m, int pct);
    if (pct > 0 && $urandom_range(99) < pct) begin
      return m & NUM_PHASES'($urandom);
    end
    return m;
  endfunction

  task automatic apply(tmc_issue_t is);
    longint t;
    int b;
    int r;
    int g;
    t = 8 * cycle + longint'(is.cmd.phase);
    b = int'({is.cmd.rank, is.cmd.bg, is.cmd.ba});
    r = int'(is.cmd.rank);
    g = int'(is.cmd.bg);
    case (is.cmd.cmd)
      CMD_ACT: begin
        act_at[b] = max2(act_at[b], t + i_tim.t_rc);
        rd_at[b]  = max2(rd_at[b], t + i_tim.t_rcd);
        wr_at[b]  = max2(wr_at[b], t + i_tim.t_rcd);
        pre_at[b] = max2(pre_at[b], t + i_tim.t_ras);
        rank_act_at[r] = max2(rank_act_at[r], t + i_tim.t_rrd_s);
        rank_rrd_at[r] = max2(rank_rrd_at[r], t + i_tim.t_rrd_s);
        bg_act_at[r][g] = max2(bg_act_at[r][g], t + i_tim.t_rrd_l);
        faw[r].push_back(t);
        if (faw[r].size() > 4) void'(faw[r].pop_front());
        if (faw[r].size() == 4) begin
          rank_act_at[r] = max2(rank_act_at[r], faw[r][0] + i_tim.t_faw);
          rank_faw_at[r] = max2(rank_faw_at[r], faw[r][0] + i_tim.t_faw);
        end
      end
      CMD_RD, CMD_RDA: begin
        pre_at[b] = max2(pre_at[b], t + i_tim.t_rtp);
        rank_rd_at[r] = max2(rank_rd_at[r], t + i_tim.t_ccd_s);
        bg_rd_at[r][g] = max2(bg_rd_at[r][g], t + i_tim.t_ccd_l);
        rank_wr_at[r] = max2(rank_wr_at[r], t + i_tim.t_rtw);
        for (int o = 0; o < MAX_RANKS; o++) begin
          if (o != r) begin
            rank_rd_at[o] = max2(rank_rd_at[o], t + 8 + i_tim.t_rtrs);
          end
        end
        if (is.cmd.cmd == CMD_RDA) begin
          act_at[b] = max2(act_at[b], t + i_tim.t_rtp + i_tim.t_rp);
          pre_at[b] = max2(pre_at[b], t + i_tim.t_rtp + i_tim.t_rp);
        end
      end
      CMD_WR, CMD_WRA: begin
        pre_at[b] = max2(pre_at[b], t + i_tim.cwl + 8 + i_tim.t_wr);
        rank_wr_at[r] = max2(rank_wr_at[r], t + i_tim.t_ccd_s);
        bg_wr_at[r][g] = max2(bg_wr_at[r][g], t + i_tim.t_ccd_l_wr);
        rank_rd_at[r] = max2(rank_rd_at[r], t + i_tim.cwl + 8 + i_tim.t_wtr_s);
        bg_rd_at[r][g] = max2(bg_rd_at[r][g], t + i_tim.cwl + 8 + i_tim.t_wtr_l);
        if (is.cmd.cmd == CMD_WRA) begin
          act_at[b] = max2(act_at[b], t + i_tim.cwl + 8 + i_tim.t_wr + i_tim.t_rp);
          pre_at[b] = max2(pre_at[b], t + i_tim.cwl + 8 + i_tim.t_wr + i_tim.t_rp);
        end
      end
      CMD_PREPB: begin
        act_at[b] = max2(act_at[b], t + i_tim.t_rp);
      end
      CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_REFSB: begin
        longint busy;
        case (is.cmd.cmd)
          CMD_REFAB: busy = i_tim.t_rp + i_tim.t_rfc;
          CMD_RFMAB: busy = i_tim.t_rp + i_tim.t_rfm;
          CMD_REFSB: busy = i_tim.t_rfcsb;
          default:   busy = i_tim.t_rp;
        endcase
        for (int k = 0; k < BANKS_PER_RANK; k++) begin
          if (is.cmd.cmd != CMD_REFSB || k % BAS == int'(is.cmd.ba)) begin
            act_at[r*BANKS_PER_RANK+k] = max2(act_at[r*BANKS_PER_RANK+k], t + busy);
          end
        end
        if (is.cmd.cmd != CMD_PREAB) begin
          rank_ref_at[r] = max2(rank_ref_at[r], t + busy);
        end
      end
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 1;
      spill <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_at[b] = 0;
        rd_at[b]  = 0;
        wr_at[b]  = 0;
        pre_at[b] = 0;
      end
      for (int r = 0; r < MAX_RANKS; r++) begin
        rank_act_at[r] = 0;
        rank_rrd_at[r] = 0;
        rank_faw_at[r] = 0;
        rank_rd_at[r]  = 0;
        rank_wr_at[r]  = 0;
        rank_ref_at[r] = 0;
        faw[r].delete();
        for (int g = 0; g < BGS; g++) begin
          bg_act_at[r][g] = 0;
          bg_rd_at[r][g]  = 0;
          bg_wr_at[r][g]  = 0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_issue[s].cmd.valid) begin
          apply(i_issue[s]);
        end
      end
      spill <= (i_issue[0].cmd.valid && i_issue[0].cmd.phase == 3'd7 &&
                is_two_ck(i_issue[0].cmd.cmd)) ||
               (i_issue[1].cmd.valid && i_issue[1].cmd.phase == 3'd7 &&
                is_two_ck(i_issue[1].cmd.cmd));
      cycle <= cycle + 1;
    end
  end

  // masks of the current cycle
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int r;
      int g;
      longint act_e;
      longint rd_e;
      longint wr_e;
      r = b / BANKS_PER_RANK;
      g = (b / BAS) % BGS;
      act_e = max2(act_at[b], max2(rank_act_at[r], bg_act_at[r][g]));
      rd_e  = max2(rd_at[b], max2(rank_rd_at[r], bg_rd_at[r][g]));
      wr_e  = max2(wr_at[b], max2(rank_wr_at[r], bg_wr_at[r][g]));
      o_act_mask[b] = legal(act_e, cycle) & hole_act[b];
      o_rd_mask[b]  = legal(rd_e, cycle) & hole_rd[b];
      o_wr_mask[b]  = legal(wr_e, cycle) & hole_wr[b];
      o_pre_mask[b] = legal(pre_at[b], cycle) & hole_pre[b];
      o_act_soon[b] = act_e <= 8 * (cycle + 2) + 7;
      o_rd_soon[b]  = rd_e <= 8 * (cycle + 2) + 7;
      o_wr_soon[b]  = wr_e <= 8 * (cycle + 2) + 7;
      o_pre_soon[b] = pre_at[b] <= 8 * (cycle + 2) + 7;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      longint all_pre;
      longint all_act;
      all_pre = 0;
      all_act = rank_ref_at[r];
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        all_pre = max2(all_pre, pre_at[r*BANKS_PER_RANK+k]);
        all_act = max2(all_act, act_at[r*BANKS_PER_RANK+k]);
      end
      o_rank_mask[r] = '0;
      o_rank_mask[r].prea  = legal(all_pre, cycle);
      o_rank_mask[r].refab = legal(all_act, cycle);
      o_rank_mask[r].rfm   = legal(all_act, cycle);
      o_rank_mask[r].mrw   = legal(all_act, cycle);
      o_rank_mask[r].mpc   = legal(all_act, cycle);
      o_rank_mask[r].sre   = legal(all_act, cycle);
      o_rank_mask[r].mrr   = legal(rank_ref_at[r], cycle);
      o_rank_mask[r].pde   = legal(rank_ref_at[r], cycle);
      o_rank_mask[r].pdx   = '1;
      o_rank_mask[r].srx   = '1;
      for (int a = 0; a < BAS; a++) begin
        longint ba_act;
        ba_act = rank_ref_at[r];
        for (int g = 0; g < BGS; g++) begin
          ba_act = max2(ba_act, act_at[r*BANKS_PER_RANK+g*BAS+a]);
        end
        o_rank_mask[r].refsb[a] = legal(ba_act, cycle);
      end
    end
    o_ca_mask = spill ? 8'hFE : 8'hFF;
  end


  // random holes, the soon vectors stay as they are
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      hole_act[b] <= jitter('1, i_jitter_pct);
      hole_rd[b]  <= jitter('1, i_jitter_pct);
      hole_wr[b]  <= jitter('1, i_jitter_pct);
      hole_pre[b] <= jitter('1, i_jitter_pct);
    end
  end

endmodule
