// Error counters, first and last record and the two interrupt events of one subchannel
module tmc_ras_log
  import tmc_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic            [15:0] i_ce_threshold,
  input  logic                   i_clear,
  input  logic                   i_valid,
  input  tmc_err_rec_t           i_rec,
  output tmc_ras_status_t        o_status
);

  localparam int COUNT_W = 16;

  logic                       is_ce;
  logic                       is_ue;
  tmc_err_rec_t               rec;
  logic         [COUNT_W-1:0] ce_from;
  logic         [COUNT_W-1:0] ue_from;
  tmc_err_rec_t               first_from;
  logic         [  COUNT_W:0] ce_next;

  logic         [COUNT_W-1:0] ce_count_r;
  logic         [COUNT_W-1:0] ue_count_r;
  tmc_err_rec_t               first_r;
  tmc_err_rec_t               last_r;
  logic                       ce_over_r;
  logic                       ue_event_r;

  // poison counts and fires as uncorrectable, its record keeps the kind
  assign is_ce      = i_valid && i_rec.kind == ECC_CE;
  assign is_ue      = i_valid && i_rec.kind inside {ECC_UE, ECC_POISON};

  // An error in the cycle of a clear is logged after it, so it is never lost.
  assign ce_from    = i_clear ? '0 : ce_count_r;
  assign ue_from    = i_clear ? '0 : ue_count_r;
  assign first_from = i_clear ? '0 : first_r;
  assign ce_next    = (COUNT_W + 1)'(ce_from) + 1'b1;

  always_comb begin
    rec       = i_rec;
    rec.valid = 1'b1;
  end

  // counters saturate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ce_count_r <= '0;
      ue_count_r <= '0;
      ce_over_r  <= 1'b0;
      ue_event_r <= 1'b0;
    end else begin
      ce_count_r <= ce_from;
      ue_count_r <= ue_from;
      if (is_ce && ce_from != '1) ce_count_r <= ce_from + 1'b1;
      if (is_ue && ue_from != '1) ue_count_r <= ue_from + 1'b1;
      ce_over_r  <= is_ce && i_ce_threshold != '0 && ce_next == (COUNT_W + 1)'(i_ce_threshold);
      ue_event_r <= is_ue;
    end
  end

  // records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_r <= '0;
      last_r  <= '0;
    end else if (is_ce || is_ue) begin
      first_r <= first_from.valid ? first_from : rec;
      last_r  <= rec;
    end else if (i_clear) begin
      first_r <= '0;
      last_r  <= '0;
    end
  end

  assign o_status.ce_count = ce_count_r;
  assign o_status.ue_count = ue_count_r;
  assign o_status.first    = first_r;
  assign o_status.last     = last_r;
  assign o_status.ce_over  = ce_over_r;
  assign o_status.ue_event = ue_event_r;

`ifndef SYNTHESIS
  a_first_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_r.valid && !i_clear |=> first_r == $past(
    first_r
  ))
  else $error("first error record overwritten");

  a_ce_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    ce_count_r == '1 && !i_clear |=> ce_count_r == '1)
  else $error("CE count wrapped");

  a_ue_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    ue_count_r == '1 && !i_clear |=> ue_count_r == '1)
  else $error("UE count wrapped");

  a_clear_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_clear |=> ce_count_r <= 16'd1 && ue_count_r <= 16'd1 && ce_count_r + ue_count_r <= 16'd1)
  else $error("counts not restarted by a clear");

  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> !$isunknown(i_rec.kind))
  else $error("error record without a kind");
`endif

endmodule
