// DDR5 timing engine: per-bank, bank-group and rank timers folded into phase masks
//
// Every constraint is a timer holding the CK left to its earliest legal CK. The engine takes the
// command slots from the PHY interface's register, a cycle after they issue, and counts each
// timer from the command's own CK. Each slot picks its reload values once, from the derived
// delays and its issue phase, and a timer only sees a load enable for its address. The legal
// phases of each command next cycle are the registered AND of its timers, and a sleeping rank
// accepts only its exit command. The cycle the engine has not seen yet is the issue stage's.
module tmc_timing
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  tmc_cfg_t                                       i_cfg,
  input  tmc_timing_t                                    i_tim,
  // commands issued in the previous cycle, from the PHY interface's slot register
  input  tmc_issue_t     [NUM_SLOTS-1:0]                 i_issue,
  // legal phases in the coming cycle
  output logic           [NUM_BANKS-1:0][NUM_PHASES-1:0] o_act_mask,
  output logic           [NUM_BANKS-1:0][NUM_PHASES-1:0] o_rd_mask,
  output logic           [NUM_BANKS-1:0][NUM_PHASES-1:0] o_wr_mask,
  output logic           [NUM_BANKS-1:0][NUM_PHASES-1:0] o_pre_mask,
  output tmc_rank_mask_t [MAX_RANKS-1:0]                 o_rank_mask,
  // ACT phases under tFAW once one more ACT to the rank is counted
  output logic           [MAX_RANKS-1:0][NUM_PHASES-1:0] o_faw_next_mask,
  output logic           [MAX_RANKS-1:0]                 o_faw_next_soon,
  // delays less one cycle, for the issue stage's own correction
  output tmc_delay_t                                     o_delay_next   [NUM_DELAYS],
  // legal within the next two cycles
  output logic           [NUM_BANKS-1:0]                 o_act_soon,
  output logic           [NUM_BANKS-1:0]                 o_rd_soon,
  output logic           [NUM_BANKS-1:0]                 o_wr_soon,
  output logic           [NUM_BANKS-1:0]                 o_pre_soon,
  // alert quiet time over
  output logic           [MAX_RANKS-1:0]                 o_quiet,
  // every timer has run out
  output logic                                           o_settled
);

  // The three rows of per-bank timers are layout targets of their own, and tmc_timing_control
  // holds the rest.
  tmc_reload_pick_t [NUM_SLOTS-1:0] bank_act_reload;
  logic             [NUM_BANKS-1:0] bank_act_select     [NUM_SLOTS];
  logic                             bank_act_first;
  tmc_legal_t                       bank_act_aged       [NUM_BANKS];
  tmc_legal_t                       bank_act_legal      [NUM_BANKS];
  logic                             bank_act_settled;
  tmc_reload_pick_t [NUM_SLOTS-1:0] bank_pre_reload;
  logic             [NUM_BANKS-1:0] bank_pre_select     [NUM_SLOTS];
  tmc_legal_t                       bank_pre_aged       [NUM_BANKS];
  tmc_legal_t                       bank_pre_legal      [NUM_BANKS];
  logic                             bank_pre_settled;
  tmc_reload_pick_t                 bank_column_reload;
  logic             [NUM_BANKS-1:0] bank_column_select;
  tmc_legal_t                       bank_column_legal   [NUM_BANKS];
  logic                             bank_column_settled;

  tmc_timing_control u_control (
    .clk                  (clk),
    .rst_n                (rst_n),
    .i_cfg                (i_cfg),
    .i_tim                (i_tim),
    .i_issue              (i_issue),
    .o_act_mask           (o_act_mask),
    .o_rd_mask            (o_rd_mask),
    .o_wr_mask            (o_wr_mask),
    .o_pre_mask           (o_pre_mask),
    .o_rank_mask          (o_rank_mask),
    .o_faw_next_mask      (o_faw_next_mask),
    .o_faw_next_soon      (o_faw_next_soon),
    .o_delay_next         (o_delay_next),
    .o_act_soon           (o_act_soon),
    .o_rd_soon            (o_rd_soon),
    .o_wr_soon            (o_wr_soon),
    .o_pre_soon           (o_pre_soon),
    .o_quiet              (o_quiet),
    .o_settled            (o_settled),
    .o_bank_act_reload    (bank_act_reload),
    .o_bank_act_select    (bank_act_select),
    .o_bank_act_first     (bank_act_first),
    .i_bank_act_aged      (bank_act_aged),
    .i_bank_act_legal     (bank_act_legal),
    .i_bank_act_settled   (bank_act_settled),
    .o_bank_pre_reload    (bank_pre_reload),
    .o_bank_pre_select    (bank_pre_select),
    .i_bank_pre_aged      (bank_pre_aged),
    .i_bank_pre_legal     (bank_pre_legal),
    .i_bank_pre_settled   (bank_pre_settled),
    .o_bank_column_reload (bank_column_reload),
    .o_bank_column_select (bank_column_select),
    .i_bank_column_legal  (bank_column_legal),
    .i_bank_column_settled(bank_column_settled)
  );

  tmc_timing_bank_act u_bank_act (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (bank_act_reload),
    .i_select      (bank_act_select),
    .i_first_wins  (bank_act_first),
    .o_legal_aged  (bank_act_aged),
    .o_legal_nxt   (bank_act_legal),
    .o_settled_aged(bank_act_settled)
  );

  tmc_timing_bank_pre u_bank_pre (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (bank_pre_reload),
    .i_select      (bank_pre_select),
    .o_legal_aged  (bank_pre_aged),
    .o_legal_nxt   (bank_pre_legal),
    .o_settled_aged(bank_pre_settled)
  );

  tmc_timing_bank_column u_bank_column (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_reload      (bank_column_reload),
    .i_select      (bank_column_select),
    .o_legal_nxt   (bank_column_legal),
    .o_settled_aged(bank_column_settled)
  );

endmodule
