// A row of timing constraints of one kind: CK left to the earliest legal CK of each
//
// Every count loses eight CK per cycle and keeps the largest of itself and the reloads of the
// slots in LOADS that select it. A slot holds one command, so its reload is the same for the whole
// row, and so is the order of the two reloads (i_first_wins) where both load the same timer. Each
// timer then compares the reloads against its own count only. The legal phases of the coming
// cycle are the AND of the phases each candidate allows, so the mask never waits for a compare.
module tmc_timing_timer
  import tmc_pkg::*;
  import tmc_timing_pkg::*;
#(
  parameter int                   COUNT = 1,
  parameter int                   WIDTH = CNT_W,
  parameter logic [NUM_SLOTS-1:0] LOADS = '1
) (
  input  logic                             clk,
  input  logic                             rst_n,
  // reload of each slot, and the timers it applies to
  input  tmc_reload_pick_t [NUM_SLOTS-1:0] i_reload,
  input  logic             [    COUNT-1:0] i_select      [NUM_SLOTS],
  // slot 0's reload is at least slot 1's
  input  logic                             i_first_wins,
  // legal phases without this cycle's reloads, for timers that are ANDed into a group
  output tmc_legal_t                       o_legal_aged  [    COUNT],
  output tmc_legal_t                       o_legal_nxt   [    COUNT],
  // every count at zero before this cycle's reloads
  output logic                             o_settled_aged
);

  localparam int SLOT_FIRST = 0;
  localparam int SLOT_SECOND = 1;

  logic [COUNT-1:0] aged_zero;

  logic [WIDTH-1:0] count_r   [COUNT];
  logic [WIDTH-1:0] count_nxt [COUNT];

  // The simulator keeps this a loop. Unrolled, a copy per timer made the model megabytes long.
  always_comb begin
    /*verilator unroll_disable*/
    for (int i = 0; i < COUNT; i++) begin
      logic [    WIDTH-1:0] aged;
      logic [NUM_SLOTS-1:0] load;
      logic [NUM_SLOTS-1:0] beats;
      logic [NUM_SLOTS-1:0] take;
      aged = WIDTH'(count_after_cycle(CNT_W'(count_r[i])));
      for (int s = 0; s < NUM_SLOTS; s++) begin
        load[s]  = LOADS[s] && i_reload[s].load && i_select[s][i];
        beats[s] = load[s] && WIDTH'(i_reload[s].value) > aged;
      end

      if (&LOADS) begin
        take[SLOT_FIRST]  = beats[SLOT_FIRST] && (!load[SLOT_SECOND] || i_first_wins);
        take[SLOT_SECOND] = beats[SLOT_SECOND] && (!load[SLOT_FIRST] || !i_first_wins);
      end else begin
        take = beats;
      end

      count_nxt[i]    = aged;
      o_legal_aged[i] = legal_after_cycle(CNT_W'(count_r[i]));
      aged_zero[i]    = o_legal_aged[i].mask[0];
      o_legal_nxt[i]  = o_legal_aged[i];
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (take[s]) begin
          count_nxt[i] = WIDTH'(i_reload[s].value);
        end
        if (load[s]) begin
          o_legal_nxt[i] = o_legal_nxt[i] & i_reload[s].legal;
        end
      end
    end
  end

  assign o_settled_aged = &aged_zero;

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int i = 0; i < COUNT; i++) begin
      if (!rst_n) begin
        count_r[i] <= '0;
      end else begin
        count_r[i] <= count_nxt[i];
      end
    end
  end

`ifndef SYNTHESIS
  // A reload is cut to WIDTH bits, so a row that takes only single fields must be given none
  // wider. Each mask must agree with the count it was folded for.
  logic reload_too_wide;
  logic mask_wrong;

  always_comb begin
    reload_too_wide = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (LOADS[s] && i_reload[s].load && (32'(i_reload[s].value) >> WIDTH) != 0) begin
        reload_too_wide = 1'b1;
      end
    end
    mask_wrong = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < COUNT; i++) begin
      if (o_legal_nxt[i] != legal_of(CNT_W'(count_nxt[i]))) begin
        mask_wrong = 1'b1;
      end
    end
  end

  a_reload_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !reload_too_wide)
  else $error("reload does not fit the timer width");

  a_legal_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_wrong)
  else $error("timer mask does not match its count");
`endif

endmodule
