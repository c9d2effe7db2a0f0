// Bank ACT timers of the timing engine (tRC, tRP, tRFCsb and the auto-precharge reloads)
module tmc_timing_bank_act
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  tmc_reload_pick_t [NUM_SLOTS-1:0] i_reload,
  input  logic             [NUM_BANKS-1:0] i_select      [NUM_SLOTS],
  // the column slot's reload is at least the row slot's
  input  logic                             i_first_wins,
  output tmc_legal_t                       o_legal_aged  [NUM_BANKS],
  output tmc_legal_t                       o_legal_nxt   [NUM_BANKS],
  output logic                             o_settled_aged
);

  tmc_timing_timer #(
    .COUNT(NUM_BANKS),
    .WIDTH(CNT_W),
    .LOADS('1)
  ) u_timer (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (i_reload),
    .i_select      (i_select),
    .i_first_wins  (i_first_wins),
    .o_legal_aged  (o_legal_aged),
    .o_legal_nxt   (o_legal_nxt),
    .o_settled_aged(o_settled_aged)
  );

endmodule
