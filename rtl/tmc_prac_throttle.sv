// Alert-rate throttling: Alerts per interval and per-port ACT budgets while throttled
module tmc_prac_throttle
  import tmc_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 i_enable,
  input  logic [         19:0] i_interval,
  input  logic [          7:0] i_alerts,
  input  logic [         11:0] i_budget,
  input  logic                 i_alert,
  input  logic                 i_act,
  input  logic [   PORT_W-1:0] i_act_port,
  output logic [NUM_PORTS-1:0] o_port_block,
  // the same after one more ACT from the port
  output logic [NUM_PORTS-1:0] o_port_block_next,
  output logic                 o_throttled,
  output logic                 o_throttle_on
);

  logic [         19:0]       timer_r;
  logic [         19:0]       timer_nxt;
  logic [          8:0]       alerts_r;
  logic [          8:0]       alerts_sum;
  logic                       throttled_r;
  logic                       ahead_r;
  logic                       ahead_nxt;
  logic                       on_pulse_r;
  logic                       run_r;
  logic [NUM_PORTS-1:0][11:0] spent_r;
  logic [NUM_PORTS-1:0][11:0] spent_nxt;
  logic [NUM_PORTS-1:0]       block_r;
  logic [NUM_PORTS-1:0]       block_next_r;
  logic                       interval_end;
  logic                       end_next;

  // An ACT the issue stage picks goes on the slots a cycle later, so the gates it sees in
  // cycle c are for slot cycle c + 1, and the decision for an interval is registered two cycles
  // before its first cycle. An Alert counts in the interval that holds its reference cycle, a
  // cycle after we see its edge, so the decision still sees every Alert of its interval.
  assign interval_end = run_r && timer_r == '0;
  assign timer_nxt    = !run_r || interval_end ? (i_interval == '0 ? '0 : i_interval - 20'd1) :
    timer_r - 20'd1;
  assign end_next = !run_r || interval_end ? i_interval <= 20'd1 : timer_r == 20'd1;
  assign alerts_sum = alerts_r + 9'(i_alert && alerts_r != '1);

  always_comb begin
    ahead_nxt = run_r && ahead_r;
    if (end_next) begin
      ahead_nxt = alerts_sum > {1'b0, i_alerts};
    end
    if (!i_enable) begin
      ahead_nxt = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      spent_nxt[p] = spent_r[p];
      if (!run_r || interval_end || !ahead_r) begin
        spent_nxt[p] = '0;
      end else if (i_act && i_act_port == PORT_W'(p) && spent_r[p] != '1) begin
        spent_nxt[p] = spent_r[p] + 12'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_r      <= '0;
      alerts_r     <= '0;
      throttled_r  <= 1'b0;
      ahead_r      <= 1'b0;
      on_pulse_r   <= 1'b0;
      run_r        <= 1'b0;
      spent_r      <= '0;
      block_r      <= '0;
      block_next_r <= '0;
    end else begin
      run_r       <= i_enable;
      timer_r     <= timer_nxt;
      alerts_r    <= !i_enable || end_next ? '0 : alerts_sum;
      ahead_r     <= ahead_nxt;
      throttled_r <= i_enable && run_r && ahead_r;
      on_pulse_r  <= i_enable && run_r && ahead_r && !throttled_r;
      spent_r     <= spent_nxt;
      // Where the next cycle ends the interval, the issue stage's ACT on the slots then still
      // belongs to the old interval, so the gate for one more ACT is the plain gate.
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (end_next) begin
          block_r[p]      <= ahead_nxt && i_budget == '0;
          block_next_r[p] <= ahead_nxt && i_budget == '0;
        end else begin
          block_r[p]      <= ahead_nxt && spent_nxt[p] >= i_budget;
          block_next_r[p] <= ahead_nxt && {1'b0, spent_nxt[p]} + 13'd1 >= {1'b0, i_budget};
        end
      end
    end
  end

  assign o_port_block      = block_r;
  assign o_port_block_next = block_next_r;
  assign o_throttled       = throttled_r;
  assign o_throttle_on     = on_pulse_r;

`ifndef SYNTHESIS
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_act && throttled_r && spent_r[i_act_port] >= i_budget))
  else $error("ACT from a port past its budget");
`endif

endmodule
