// Bank PRE timers of the timing engine (tRAS, tRTP and the write recovery)
module tmc_timing_bank_pre
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  tmc_reload_pick_t [NUM_SLOTS-1:0] i_reload,
  input  logic             [NUM_BANKS-1:0] i_select      [NUM_SLOTS],
  output tmc_legal_t                       o_legal_aged  [NUM_BANKS],
  output tmc_legal_t                       o_legal_nxt   [NUM_BANKS],
  output logic                             o_settled_aged
);

  localparam int SLOT_COL = 0;
  localparam int SLOT_ROW = 1;

  // no order between the slots, see the assertion below
  tmc_timing_timer #(
    .COUNT(NUM_BANKS),
    .WIDTH(CNT_W),
    .LOADS('1)
  ) u_timer (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (i_reload),
    .i_select      (i_select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (o_legal_aged),
    .o_legal_nxt   (o_legal_nxt),
    .o_settled_aged(o_settled_aged)
  );

`ifndef SYNTHESIS
  // The slots need no order here: a column command and an ACT never address one bank in the
  // same cycle, because one needs the bank open and the other closed.
  a_bank_pre_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(i_reload[SLOT_COL].load && i_reload[SLOT_ROW].load &&
      |(i_select[SLOT_COL] & i_select[SLOT_ROW])))
  else $error("both slots load one bank PRE timer");
`endif

endmodule
