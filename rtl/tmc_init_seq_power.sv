// Power state of the ranks of one subchannel, with automatic power-down and self-refresh
//
// The state of each rank follows the PDE, PDX, SRE and SRX seen on the slots, whoever asked for
// them. In normal operation we also keep an idle count per rank and ask for PDE once it reaches
// the programmed idle time, for PDX when the rank is needed, and for SRE or SRX as software asks.
// While the queues drain for a quiesce we only wake ranks, including a rank in self-refresh that
// still has queued requests, so that the drain always ends.
module tmc_init_seq_power
  import tmc_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           i_two_ranks,
  input  logic                           i_enable,
  input  logic                           i_drain,
  input  logic                           i_pd_en,
  input  logic           [         15:0] i_pd_idle,
  input  logic           [MAX_RANKS-1:0] i_sr_req,
  input  tmc_issue_t     [NUM_SLOTS-1:0] i_issue,
  input  logic           [MAX_RANKS-1:0] i_wake,
  input  logic           [MAX_RANKS-1:0] i_rank_pending,
  input  logic           [MAX_RANKS-1:0] i_obligation,
  input  logic           [MAX_RANKS-1:0] i_quiet,
  input  logic           [MAX_RANKS-1:0] i_debt_due,
  input  logic                           i_ts_window,
  input  logic                           i_srx_allowed,
  output tmc_pwr_e       [MAX_RANKS-1:0] o_pwr,
  output tmc_maint_req_t                 o_req
);

  localparam int IDLE_W = 16;

  tmc_pwr_e       [MAX_RANKS-1:0]             pwr_r;
  tmc_pwr_e       [MAX_RANKS-1:0]             pwr_nxt;
  logic           [MAX_RANKS-1:0][IDLE_W-1:0] idle_r;
  logic           [MAX_RANKS-1:0][IDLE_W-1:0] idle_nxt;
  logic           [MAX_RANKS-1:0]             present;
  logic           [MAX_RANKS-1:0]             idle_now;
  logic           [MAX_RANKS-1:0]             want_exit;
  logic           [MAX_RANKS-1:0]             want_sre;
  logic           [MAX_RANKS-1:0]             want_pde;
  tmc_maint_req_t                             req_r;
  tmc_maint_req_t                             req_nxt;

  // power state after this cycle's commands
  always_comb begin
    pwr_nxt = pwr_r;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_issue[s].cmd.valid) begin
        unique case (i_issue[s].cmd.cmd)
          CMD_PDE:          pwr_nxt[i_issue[s].cmd.rank] = PWR_PD;
          CMD_SRE:          pwr_nxt[i_issue[s].cmd.rank] = PWR_SR;
          CMD_PDX, CMD_SRX: pwr_nxt[i_issue[s].cmd.rank] = PWR_AWAKE;
          default:          ;
        endcase
      end
    end
  end

  // idle time per rank
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      present[r] = (r == 0) || i_two_ranks;
      idle_now[r] = i_enable && present[r] && i_pd_en && pwr_r[r] == PWR_AWAKE && !i_sr_req[r]
        && !i_rank_pending[r] && !i_wake[r] && !i_obligation[r] && i_quiet[r]
        && !i_debt_due[r] && !i_ts_window;
      if (!idle_now[r]) begin
        idle_nxt[r] = '0;
      end else if (idle_r[r] != '1) begin
        idle_nxt[r] = idle_r[r] + 1'b1;
      end else begin
        idle_nxt[r] = idle_r[r];
      end
    end
  end

  // What each rank needs next. In timing-safe mode an SRX is decided only where the cadence
  // allows it, just before a point that finds the rank in self-refresh, so its tXS never meets a
  // cadence command. A PDX inside the window is the wake the window asks for.
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      want_exit[r] = present[r] && ((pwr_nxt[r] == PWR_PD
        && (i_rank_pending[r] || i_wake[r] || i_sr_req[r]))
        || (pwr_nxt[r] == PWR_SR && i_srx_allowed
        && (!i_sr_req[r] || (i_drain && i_rank_pending[r]))));
      want_sre[r] = i_enable && present[r] && pwr_nxt[r] == PWR_AWAKE && i_sr_req[r]
        && !(|i_obligation) && !i_ts_window;
      want_pde[r] = pwr_nxt[r] == PWR_AWAKE && idle_now[r] && idle_r[r] >= i_pd_idle;
    end
  end

  // exits first, then self-refresh entry, then power-down entry, lowest rank first
  always_comb begin
    req_nxt = '0;
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (want_pde[r]) begin
        req_nxt.valid = 1'b1;
        req_nxt.cmd   = CMD_PDE;
        req_nxt.rank  = RANK_W'(r);
      end
    end
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (want_sre[r]) begin
        req_nxt.valid = 1'b1;
        req_nxt.cmd   = CMD_SRE;
        req_nxt.rank  = RANK_W'(r);
      end
    end
    for (int r = MAX_RANKS - 1; r >= 0; r--) begin
      if (want_exit[r]) begin
        req_nxt.valid = 1'b1;
        req_nxt.cmd   = (pwr_nxt[r] == PWR_PD) ? CMD_PDX : CMD_SRX;
        req_nxt.rank  = RANK_W'(r);
      end
    end
    req_nxt.drain = req_nxt.cmd inside {CMD_PDE, CMD_SRE};
    if (!i_enable && !i_drain) begin
      req_nxt = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_r  <= {MAX_RANKS{PWR_AWAKE}};
      idle_r <= '0;
      req_r  <= '0;
    end else begin
      pwr_r  <= pwr_nxt;
      idle_r <= idle_nxt;
      req_r  <= req_nxt;
    end
  end

  assign o_pwr = pwr_r;
  assign o_req = req_r;

`ifndef SYNTHESIS
  a_exit_from_sleep :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_issue[NUM_SLOTS-1].cmd.valid && i_issue[NUM_SLOTS-1].cmd.cmd inside {CMD_PDX, CMD_SRX}
      |-> pwr_r[i_issue[NUM_SLOTS-1].cmd.rank] != PWR_AWAKE)
  else $error("PDX or SRX to a rank that is awake");

  a_entry_when_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_issue[NUM_SLOTS-1].cmd.valid && i_issue[NUM_SLOTS-1].cmd.cmd inside {CMD_PDE, CMD_SRE}
      |-> pwr_r[i_issue[NUM_SLOTS-1].cmd.rank] == PWR_AWAKE)
  else $error("PDE or SRE to a rank that is not awake");

  a_sleeping_rank_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_issue[NUM_SLOTS-1].cmd.valid
      && !(i_issue[NUM_SLOTS-1].cmd.cmd inside {CMD_PDX, CMD_SRX})
      |-> pwr_r[i_issue[NUM_SLOTS-1].cmd.rank] == PWR_AWAKE)
  else $error("command to a rank in power-down or self-refresh");

  a_sleeping_rank_no_column :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_issue[0].cmd.valid |-> pwr_r[i_issue[0].cmd.rank] == PWR_AWAKE)
  else $error("column command to a rank in power-down or self-refresh");
`endif

endmodule
