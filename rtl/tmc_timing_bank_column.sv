// Bank column timers of the timing engine (tRCD), loaded by the row slot's ACT only
module tmc_timing_bank_column
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  // reload of the row slot, and the bank it applies to
  input  tmc_reload_pick_t                 i_reload,
  input  logic             [NUM_BANKS-1:0] i_select,
  output tmc_legal_t                       o_legal_nxt   [NUM_BANKS],
  output logic                             o_settled_aged
);

  localparam int SLOT_COL = 0;
  localparam int SLOT_ROW = 1;
  localparam logic [NUM_SLOTS-1:0] FROM_ROW = NUM_SLOTS'(1 << SLOT_ROW);

  tmc_reload_pick_t [NUM_SLOTS-1:0] reload;
  logic             [NUM_BANKS-1:0] select [NUM_SLOTS];

  always_comb begin
    reload           = '0;
    reload[SLOT_ROW] = i_reload;
    select[SLOT_COL] = '0;
    select[SLOT_ROW] = i_select;
  end

  // verilator lint_off PINCONNECTEMPTY
  // the column timers are not grouped
  tmc_timing_timer #(
    .COUNT(NUM_BANKS),
    .WIDTH(FIELD_CNT_W),
    .LOADS(FROM_ROW)
  ) u_timer (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (reload),
    .i_select      (select),
    .i_first_wins  (1'b0),
    .o_legal_aged  (),
    .o_legal_nxt   (o_legal_nxt),
    .o_settled_aged(o_settled_aged)
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
