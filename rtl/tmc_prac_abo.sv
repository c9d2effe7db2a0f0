// ABO window of one rank: remaining RFMab count, and the ACT count, ACT limit and deadline of
// the earliest Alert still waiting for the first RFMab
//
// The start pulse comes in cycle R, and the window already covers the commands on the pins in
// R. Each window keeps the RFM count and ACT limit read in A + 1, and a kept count that stands
// for several Alerts is checked against the smallest of their limits. Gates are registered from
// next-state values, the ACT gate also for one more ACT, and the gates of R from the values of
// A + 1, because the window's own registers do not hold the new Alert there yet.
module tmc_prac_abo
  import tmc_pkg::*;
#(
  parameter int LEFT_W = 15
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      i_start,
  // the new Alert's RFM count and ACT limit, read with i_start
  input  logic        [        2:0] i_count,
  input  logic        [        1:0] i_limit,
  // the ACT limit read now, which a start pulse in the next cycle brings as i_limit
  input  logic        [        1:0] i_limit_now,
  input  logic        [  TIM_W-1:0] i_t_abo,
  input  logic        [  TIM_W-1:0] i_t_rfc,
  input  logic        [  TIM_W-1:0] i_t_rfm,
  input  logic        [  TIM_W-1:0] i_t_xs,
  input  logic signed [ LEFT_W-1:0] i_act_thr,
  input  logic signed [ LEFT_W-1:0] i_rd_thr,
  input  logic signed [ LEFT_W-1:0] i_wr_thr,
  input  logic signed [ LEFT_W-1:0] i_drain_thr,
  input  tmc_pwr_e                  i_pwr,
  // commands to this rank in this cycle
  input  logic                      i_act,
  input  logic                      i_rfm,
  input  logic                      i_refab,
  input  logic                      i_srx,
  input  logic        [PHASE_W-1:0] i_phase,
  output logic                      o_need,
  output logic                      o_first,
  output logic                      o_need_nxt,
  output logic                      o_due_nxt,
  output logic                      o_drain_nxt,
  output logic                      o_act_block,
  output logic                      o_act_block_next,
  // ACT gates for the cycle of a start pulse, for an Alert seen now
  output logic                      o_open_block,
  output logic                      o_open_next,
  output logic                      o_rd_block,
  output logic                      o_wr_block
);

  localparam int BUSY_W = TIM_W + 1;
  localparam logic signed [LEFT_W-1:0] LEFT_MIN = -(LEFT_W'(1) <<< (LEFT_W - 2));

  logic        [       2:0] need_r;
  logic        [       2:0] need_nxt;
  logic        [       1:0] acts_r;
  logic        [       1:0] acts_nxt;
  logic                     first_r;
  logic                     first_nxt;
  logic                     hold_r;
  logic                     hold_nxt;
  logic        [       1:0] limit_r;
  logic        [       1:0] limit_nxt;
  logic signed [LEFT_W-1:0] left_r;
  logic signed [LEFT_W-1:0] left_nxt;
  logic signed [LEFT_W-1:0] kept_left;
  logic                     waiting;
  logic                     restart;
  logic                     use_kept;
  logic                     act_cut_nxt;
  logic                     rd_cut_nxt;
  logic                     wr_cut_nxt;
  logic                     drain_cut_nxt;
  logic        [BUSY_W-1:0] busy_r;
  logic        [BUSY_W-1:0] busy_nxt;
  logic        [  BUSY_W:0] busy_load;
  logic                     open_nxt;
  logic signed [LEFT_W-1:0] abo_less_r;
  logic signed [LEFT_W-1:0] start_left;
  logic        [       2:0] start_need;
  logic                     act_block_r;
  logic                     act_block_next_r;
  logic                     rd_block_r;
  logic                     wr_block_r;
  logic                     drain_nxt;
  logic                     waiting_nxt;
  logic        [       1:0] open_limit;
  logic        [       1:0] open_acts;
  logic                     open_block_r;
  logic                     open_next_r;

  // REFab, RFMab and SRX busy time, CK left from phase 0 of the next cycle
  always_comb begin
    busy_load = '0;
    if (i_refab) begin
      busy_load = (BUSY_W + 1)'(i_phase) + (BUSY_W + 1)'(i_t_rfc);
    end else if (i_rfm) begin
      busy_load = (BUSY_W + 1)'(i_phase) + (BUSY_W + 1)'(i_t_rfm);
    end else if (i_srx) begin
      busy_load = (BUSY_W + 1)'(i_phase) + (BUSY_W + 1)'(i_t_xs);
    end
    if (i_refab || i_rfm || i_srx) begin
      busy_nxt = busy_load > (BUSY_W + 1)'(8) ? BUSY_W'(busy_load - (BUSY_W + 1)'(8)) : '0;
    end else begin
      busy_nxt = busy_r > BUSY_W'(8) ? busy_r - BUSY_W'(8) : '0;
    end
  end

  // A window opening in this cycle starts at phase 0 or where the busy time of an earlier
  // REFab, RFMab or SRX ends. A command of this cycle does not move it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abo_less_r <= '0;
    end else begin
      abo_less_r <= LEFT_W'(i_t_abo) - LEFT_W'(8);
    end
  end

  assign start_left = LEFT_W'(busy_r) + abo_less_r;
  assign start_need = i_rfm ? i_count - 3'd1 : i_count;

  // obligation state
  assign waiting    = need_r != '0 && !first_r;
  assign restart    = i_start && i_pwr != PWR_SR;

  always_comb begin
    need_nxt  = need_r;
    acts_nxt  = acts_r;
    first_nxt = first_r;
    hold_nxt  = hold_r;
    limit_nxt = limit_r;
    kept_left = left_r;

    if (need_r != '0) begin
      if (i_rfm) begin
        need_nxt  = need_r - 3'd1;
        first_nxt = 1'b1;
      end
      if (i_act && acts_r != 2'd3) begin
        acts_nxt = acts_r + 2'd1;
      end
      if (left_r > LEFT_MIN + LEFT_W'(8)) begin
        kept_left = left_r - LEFT_W'(8);
      end
    end

    // A new Alert reloads the count. While an earlier Alert still waits for its first RFMab,
    // that Alert's ACT count and deadline stay in force, and a rank already inside its RFM
    // sequence stays closed to ACTs until the reloaded count is served. The kept count then
    // stands for the new Alert as well, so the smaller of the two limits applies to it.
    if (restart) begin
      need_nxt  = start_need;
      first_nxt = i_rfm;
      hold_nxt  = hold_r || first_r;
      if (!waiting) begin
        acts_nxt  = {1'b0, i_act};
        limit_nxt = i_limit;
      end else if (i_limit < limit_r) begin
        limit_nxt = i_limit;
      end
    end

    if (i_pwr == PWR_SR) begin
      need_nxt = '0;
    end
    if (need_nxt == '0) begin
      acts_nxt  = '0;
      first_nxt = 1'b0;
      hold_nxt  = 1'b0;
    end
  end

  // earliest deadline
  assign use_kept = !restart || waiting;
  assign left_nxt = restart && (!waiting || start_left < kept_left) ? start_left : kept_left;

  // The cut-offs compare both deadlines rather than the earlier one, to keep the compare of
  // the two off the gate paths.
  always_comb begin
    act_cut_nxt   = (use_kept && kept_left < i_act_thr) || (restart && start_left < i_act_thr);
    rd_cut_nxt    = (use_kept && kept_left < i_rd_thr) || (restart && start_left < i_rd_thr);
    wr_cut_nxt    = (use_kept && kept_left < i_wr_thr) || (restart && start_left < i_wr_thr);
    drain_cut_nxt = (use_kept && kept_left < i_drain_thr) || (restart && start_left < i_drain_thr);
  end

  assign open_nxt  = need_nxt != '0;
  assign drain_nxt = open_nxt && (first_nxt || hold_nxt || drain_cut_nxt);

  // A window opening in the next cycle takes i_limit_now. If an earlier Alert will still be
  // waiting then, its kept count stands for the new Alert too.
  always_comb begin
    waiting_nxt = open_nxt && !first_nxt;
    open_limit  = waiting_nxt && limit_nxt < i_limit_now ? limit_nxt : i_limit_now;
    open_acts   = waiting_nxt ? acts_nxt : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_r           <= '0;
      acts_r           <= '0;
      first_r          <= 1'b0;
      hold_r           <= 1'b0;
      limit_r          <= '0;
      left_r           <= '0;
      busy_r           <= '0;
      act_block_r      <= 1'b0;
      act_block_next_r <= 1'b0;
      open_block_r     <= 1'b0;
      open_next_r      <= 1'b0;
      rd_block_r       <= 1'b0;
      wr_block_r       <= 1'b0;
    end else begin
      need_r <= need_nxt;
      acts_r <= acts_nxt;
      first_r <= first_nxt;
      hold_r <= hold_nxt;
      limit_r <= limit_nxt;
      left_r <= left_nxt;
      busy_r <= busy_nxt;
      act_block_r <= open_nxt && (first_nxt || hold_nxt || acts_nxt >= limit_nxt || act_cut_nxt);
      act_block_next_r <= open_nxt && (first_nxt || hold_nxt || {1'b0, acts_nxt} + 3'd1 >=
        {1'b0, limit_nxt} || act_cut_nxt);
      open_block_r <= open_acts >= open_limit;
      open_next_r <= {1'b0, open_acts} + 3'd1 >= {1'b0, open_limit};
      rd_block_r <= open_nxt && (first_nxt || hold_nxt || rd_cut_nxt);
      wr_block_r <= open_nxt && (first_nxt || hold_nxt || wr_cut_nxt);
    end
  end

  assign o_need           = need_r != '0;
  assign o_first          = first_r;
  assign o_need_nxt       = open_nxt;
  assign o_due_nxt        = open_nxt && !first_nxt;
  assign o_drain_nxt      = drain_nxt;
  assign o_act_block      = act_block_r;
  assign o_act_block_next = act_block_next_r;
  assign o_open_block     = open_block_r;
  assign o_open_next      = open_next_r;
  assign o_rd_block       = rd_block_r;
  assign o_wr_block       = wr_block_r;

`ifndef SYNTHESIS
  a_act_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(need_r != '0 && !first_r && i_act && acts_r >= limit_r))
  else $error("ACT beyond the limit of the ABO window");

  a_act_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(need_r != '0 && (first_r || hold_r) && i_act))
  else $error("ACT inside the RFM sequence");

  a_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(need_r != '0 && !first_r && (i_rfm ? left_r < LEFT_W'(i_phase) : left_r < LEFT_W'(8))))
  else $error("first RFMab after the ABO deadline");

  a_gate_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(need_r != '0 && !first_r && acts_r >= limit_r && !act_block_r))
  else $error("ACT gate open at the ACT limit");

  a_gate_next_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(need_r != '0 && !first_r && {1'b0, acts_r} + 3'd1 >= {1'b0, limit_r} && !act_block_next_r))
  else $error("ACT gate for one more ACT open at the ACT limit");
`endif

endmodule
