// Block masks and soon flags of the previous-cycle correction, one per delay and issue phase
//
// The correction needs, for a command at phase p of the previous cycle, the phases that a delay
// leaves legal in the current one, and whether the delay still lets the next command issue
// within two cycles. That depends on the timing set only, so we work it out for all eight
// phases here and register it. The correction is then an 8-to-1 select by the registered phase,
// and the timing engine's delay table is off every path to the slots.
module tmc_sched_corr_table
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  tmc_delay_t                    i_delay[NUM_DELAYS],
  // only the assertion reads the slots
  input  tmc_phy_cmd_t [ NUM_SLOTS-1:0] i_prev,
  output tmc_block_t                    o_block[NUM_DELAYS],
  output logic         [NUM_PHASES-1:0] o_soon [NUM_DELAYS]
);

  tmc_block_t                  block_nxt[NUM_DELAYS];
  tmc_block_t                  block_r  [NUM_DELAYS];
  logic       [NUM_PHASES-1:0] soon_nxt [NUM_DELAYS];
  logic       [NUM_PHASES-1:0] soon_r   [NUM_DELAYS];

  // verilator lint_off UNUSEDSIGNAL
  // only the mask of the reload matters here
  function automatic tmc_block_t masks_of(tmc_delay_t delay);
    tmc_block_t       masks;
    tmc_reload_pick_t pick;
    for (int p = 0; p < NUM_PHASES; p++) begin
      pick     = reload_at(delay, PHASE_W'(p));
      masks[p] = pick.legal.mask;
    end
    return masks;
  endfunction

  function automatic logic [NUM_PHASES-1:0] soon_of(tmc_delay_t delay);
    logic             [NUM_PHASES-1:0] soon;
    tmc_reload_pick_t                  pick;
    for (int p = 0; p < NUM_PHASES; p++) begin
      pick    = reload_at(delay, PHASE_W'(p));
      soon[p] = pick.legal.soon;
    end
    return soon;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    /*verilator unroll_disable*/
    for (int k = 0; k < NUM_DELAYS; k++) begin
      block_nxt[k] = masks_of(i_delay[k]);
      soon_nxt[k]  = soon_of(i_delay[k]);
    end
  end

  // The masks follow the timing set alone, like the delay table they come from, so they need
  // no reset.
  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int k = 0; k < NUM_DELAYS; k++) begin
      block_r[k] <= block_nxt[k];
      soon_r[k]  <= soon_nxt[k];
    end
  end

  assign o_block = block_r;
  assign o_soon  = soon_r;

`ifndef SYNTHESIS
  // The register lags the delay table by a cycle. After a change of the active set it holds the
  // new masks from the cycle the slots are handed back (c + 4 after the copy pulse), so no
  // command of a cycle before that is ever corrected with the old ones. Only a column command,
  // ACT, PREpb or MRR makes the correction read a delay.
  logic uses_delay;
  logic settled;

  always_comb begin
    uses_delay = i_prev[0].valid || (i_prev[1].valid &&
      i_prev[1].cmd inside {CMD_ACT, CMD_PREPB, CMD_MRR});
    settled = 1'b1;
    for (int k = 0; k < NUM_DELAYS; k++) begin
      if (block_r[k] != block_nxt[k] || soon_r[k] != soon_nxt[k]) begin
        settled = 1'b0;
      end
    end
  end

  a_block_settled :
  assert property (@(posedge clk) disable iff (!rst_n) uses_delay |-> settled)
  else $error("previous-cycle correction read block masks of an old timing set");
`endif

endmodule
