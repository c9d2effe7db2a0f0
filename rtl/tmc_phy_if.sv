// PHY interface: slots registered with unused fields zeroed, write data placement, read tracking
// and assembly, and Alert sampling. The slot register is the scheduler's boundary register: the
// PHY outputs come straight from it, and every other unit takes the slots from here. Each read
// enters the tracker with its tag and DRAM address. A RD carries no row, so we keep the row that
// each bank was opened with. The Alert pin is registered once and passed on with no filter.
module tmc_phy_if
  import tmc_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // only the latencies and the read window matter here
  input  tmc_cfg_t                               i_cfg,
  input  tmc_timing_t                            i_tim,
  // verilator lint_on UNUSEDSIGNAL
  // issued commands, and the same slots registered for the other units
  input  tmc_issue_t   [NUM_SLOTS-1:0]           i_issue,
  output tmc_issue_t   [NUM_SLOTS-1:0]           o_issue,
  // write bursts in WR issue order
  input  logic                                   i_wr_burst_valid,
  input  logic         [  BURST_W-1:0]           i_wr_burst,
  // PHY
  output tmc_phy_cmd_t [NUM_SLOTS-1:0]           o_phy_cmd,
  output logic         [   NUM_UI-1:0][UI_W-1:0] o_phy_wdata,
  output logic         [   NUM_UI-1:0]           o_phy_wdata_en,
  input  logic         [   NUM_UI-1:0][UI_W-1:0] i_phy_rdata,
  input  logic         [   NUM_UI-1:0]           i_phy_rdata_valid,
  input  logic                                   i_phy_alert,
  // assembled read bursts in issue order
  output logic                                   o_rd_valid,
  output tmc_tag_t                               o_rd_tag,
  output tmc_daddr_t                             o_rd_addr,
  output logic         [  BURST_W-1:0]           o_rd_burst,
  output logic                                   o_rd_fenced,
  // registered Alert
  output logic                                   o_alert,
  // timeout fence and events
  output logic                                   o_fence,
  output logic                                   o_timeout,
  output logic                                   o_rdata_unexpected
);

  localparam int SLOT_COL = 0;
  localparam int SLOT_ROW = 1;

  tmc_phy_cmd_t [NUM_SLOTS-1:0]              cmd_nxt;
  tmc_tag_t     [NUM_SLOTS-1:0]              tag_r;
  logic         [NUM_SLOTS-1:0]              rd_valid;
  logic         [NUM_SLOTS-1:0][PHASE_W-1:0] rd_phase;
  logic                                      wr_valid;

  // keep only the fields the command uses
  function automatic tmc_phy_cmd_t clean(tmc_phy_cmd_t cmd);
    tmc_phy_cmd_t out;
    out = '0;
    if (cmd.valid) begin
      out.valid = 1'b1;
      out.phase = cmd.phase;
      out.cmd   = cmd.cmd;
      out.rank  = cmd.rank;
      case (cmd.cmd)
        CMD_ACT: begin
          out.bg  = cmd.bg;
          out.ba  = cmd.ba;
          out.row = cmd.row;
        end
        CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
          out.bg  = cmd.bg;
          out.ba  = cmd.ba;
          out.col = cmd.col;
        end
        CMD_PREPB: begin
          out.bg = cmd.bg;
          out.ba = cmd.ba;
        end
        CMD_REFSB: begin
          out.ba = cmd.ba;
        end
        CMD_MRW: begin
          out.mra = cmd.mra;
          out.mrd = cmd.mrd;
        end
        CMD_MRR: begin
          out.mra = cmd.mra;
        end
        CMD_MPC: begin
          out.mrd = cmd.mrd;
        end
        default: ;
      endcase
    end
    return out;
  endfunction

  // command slots
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cmd_nxt[s] = clean(i_issue[s].cmd);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_phy_cmd <= '0;
      tag_r     <= '0;
      o_alert   <= 1'b0;
    end else begin
      o_phy_cmd <= cmd_nxt;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        tag_r[s] <= i_issue[s].tag;
      end
      o_alert <= i_phy_alert;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_issue[s].cmd = o_phy_cmd[s];
      o_issue[s].tag = tag_r[s];
    end
  end

  // open row of every bank, written by the ACTs on the PHY
  logic       [ NUM_BANKS-1:0][ROW_W-1:0] open_row_r;
  logic       [BANK_IDX_W-1:0]            rd_bank;
  tmc_daddr_t [ NUM_SLOTS-1:0]            rd_addr;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (o_phy_cmd[s].valid && o_phy_cmd[s].cmd == CMD_ACT) begin
        open_row_r[{o_phy_cmd[s].rank, o_phy_cmd[s].bg, o_phy_cmd[s].ba}] <= o_phy_cmd[s].row;
      end
    end
  end

  // A RD follows its ACT by tRCD, always more than a cycle, so the table already holds its row.
  // MRR has no address.
  assign rd_bank = {o_phy_cmd[SLOT_COL].rank, o_phy_cmd[SLOT_COL].bg, o_phy_cmd[SLOT_COL].ba};

  always_comb begin
    rd_addr                = '0;
    rd_addr[SLOT_COL].rank = o_phy_cmd[SLOT_COL].rank;
    rd_addr[SLOT_COL].bg   = o_phy_cmd[SLOT_COL].bg;
    rd_addr[SLOT_COL].ba   = o_phy_cmd[SLOT_COL].ba;
    rd_addr[SLOT_COL].row  = open_row_r[rd_bank];
    rd_addr[SLOT_COL].col  = o_phy_cmd[SLOT_COL].col[COL_W-1-:LCOL_W];
  end

  // data commands on the PHY this cycle
  always_comb begin
    wr_valid = o_phy_cmd[SLOT_COL].valid && o_phy_cmd[SLOT_COL].cmd inside {CMD_WR, CMD_WRA};
    rd_valid[SLOT_COL]   = o_phy_cmd[SLOT_COL].valid
                        && o_phy_cmd[SLOT_COL].cmd inside {CMD_RD, CMD_RDA};
    rd_valid[SLOT_ROW] = o_phy_cmd[SLOT_ROW].valid && o_phy_cmd[SLOT_ROW].cmd == CMD_MRR;
    rd_phase[SLOT_COL] = o_phy_cmd[SLOT_COL].phase;
    rd_phase[SLOT_ROW] = o_phy_cmd[SLOT_ROW].phase;
  end

  tmc_phy_if_wdata u_wdata (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_cwl        (i_tim.cwl),
    .i_wr_off     (i_cfg.phy_wr_off),
    .i_wr_valid   (wr_valid),
    .i_wr_phase   (o_phy_cmd[SLOT_COL].phase),
    .i_burst_valid(i_wr_burst_valid),
    .i_burst      (i_wr_burst),
    .o_wdata      (o_phy_wdata),
    .o_wdata_en   (o_phy_wdata_en)
  );

  tmc_phy_if_rdata u_rdata (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_cl         (i_tim.cl),
    .i_rd_lat     (i_cfg.phy_rd_lat),
    .i_rd_window  (i_cfg.rd_window),
    .i_rd_valid   (rd_valid),
    .i_rd_phase   (rd_phase),
    .i_rd_tag     (tag_r),
    .i_rd_addr    (rd_addr),
    .i_rdata      (i_phy_rdata),
    .i_rdata_valid(i_phy_rdata_valid),
    .o_valid      (o_rd_valid),
    .o_tag        (o_rd_tag),
    .o_addr       (o_rd_addr),
    .o_burst      (o_rd_burst),
    .o_fenced     (o_rd_fenced),
    .o_fence      (o_fence),
    .o_timeout    (o_timeout),
    .o_unexpected (o_rdata_unexpected)
  );

`ifndef SYNTHESIS
  a_no_command_in_reset :
  assert property (@(posedge clk) !rst_n |=> !o_phy_cmd[0].valid && !o_phy_cmd[1].valid)
  else $error("command on the PHY in reset");

  a_no_wdata_in_reset :
  assert property (@(posedge clk) !rst_n |=> o_phy_wdata_en == '0)
  else $error("write data enabled in reset");

  a_mrr_in_row_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_issue[SLOT_COL].cmd.valid && i_issue[SLOT_COL].cmd.cmd == CMD_MRR))
  else $error("MRR in the column slot");
`endif

endmodule
