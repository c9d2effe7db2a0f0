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
  logic [          8:0]       alerts_r;
  logic                       throttled_r;
  logic                       on_pulse_r;
  logic                       run_r;
  logic [NUM_PORTS-1:0][11:0] spent_r;
  logic [NUM_PORTS-1:0][11:0] spent_nxt;
  logic [NUM_PORTS-1:0]       block_r;
  logic [NUM_PORTS-1:0]       block_next_r;
  logic                       interval_end;
  logic                       throttled_nxt;

  assign interval_end = run_r && timer_r == '0;

  // A new interval starts after the cycle with timer zero. Its Alert count and budgets restart
  // there, and the throttle decision takes the count that includes that last cycle.
  always_comb begin
    throttled_nxt = throttled_r;
    if (interval_end) begin
      throttled_nxt = alerts_r + 9'(i_alert) > {1'b0, i_alerts};
    end
    if (!i_enable || !run_r) begin
      throttled_nxt = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      spent_nxt[p] = spent_r[p];
      if (interval_end || !throttled_nxt) begin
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
      on_pulse_r   <= 1'b0;
      run_r        <= 1'b0;
      spent_r      <= '0;
      block_r      <= '0;
      block_next_r <= '0;
    end else begin
      run_r <= i_enable;
      if (!i_enable || !run_r || interval_end) begin
        timer_r  <= i_interval == '0 ? '0 : i_interval - 20'd1;
        alerts_r <= '0;
      end else begin
        timer_r <= timer_r - 20'd1;
        if (i_alert && alerts_r != '1) begin
          alerts_r <= alerts_r + 9'd1;
        end
      end
      throttled_r <= throttled_nxt;
      on_pulse_r  <= throttled_nxt && !throttled_r;
      spent_r     <= spent_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        block_r[p]      <= throttled_nxt && spent_nxt[p] >= i_budget;
        block_next_r[p] <= throttled_nxt && {1'b0, spent_nxt[p]} + 13'd1 >= {1'b0, i_budget};
      end
    end
  end

  assign o_port_block      = block_r;
  assign o_port_block_next = block_next_r;
  assign o_throttled       = throttled_r;
  assign o_throttle_on     = on_pulse_r;

`ifndef SYNTHESIS
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_act && block_r[i_act_port]))
  else $error("ACT from a port past its budget");
`endif

endmodule
