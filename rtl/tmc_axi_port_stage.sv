// Map stage of a port: the offer register of one direction and its lookups.
// The line that heads the offer in the next cycle is either the one held now or a new one. With
// LATE_TAKE set, which of the two is only known late (the write grant waits for the write
// queue's ready), so both are looked up in parallel and the choice only picks the result. A
// read grant comes from registers early in the cycle, so the read side chooses the line first
// and looks up only that one.
module tmc_axi_port_stage
  import tmc_pkg::*;
#(
  parameter logic [PORT_W-1:0] PORT      = '0,
  parameter bit                LATE_TAKE = 1'b1
) (
  input  logic                                                            clk,
  input  tmc_amap_t                                                       i_amap,
  input  logic                                                            i_take_new,
  input  logic          [LINE_ADDR_W-1:0]                                 i_new_line,
  input  logic          [      QOS_W-1:0]                                 i_new_qos,
  input  logic          [     NUM_SC-1:0][ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] i_wq_line,
  input  logic          [     NUM_SC-1:0][ WQ_DEPTH-1:0]                  i_wq_pending,
  input  logic          [     NUM_SC-1:0][NUM_BANKS-1:0]                  i_bank_open,
  input  logic          [     NUM_SC-1:0][NUM_BANKS-1:0][      ROW_W-1:0] i_bank_row,
  output tmc_line_req_t                                                   o_req
);

  tmc_line_req_t offer_r;
  tmc_line_req_t new_req;
  tmc_line_req_t held_req;

  // new line
  tmc_addr_map u_addr_map (
    .i_amap(i_amap),
    .i_line(i_new_line),
    .o_sc  (new_req.sc),
    .o_addr(new_req.req.addr)
  );

  assign new_req.req.port  = PORT;
  assign new_req.req.qos   = i_new_qos;
  assign new_req.req.line  = i_new_line;

  // held line, map kept from its first cycle
  assign held_req.sc       = offer_r.sc;
  assign held_req.req.port = offer_r.req.port;
  assign held_req.req.qos  = offer_r.req.qos;
  assign held_req.req.line = offer_r.req.line;
  assign held_req.req.addr = offer_r.req.addr;

  if (LATE_TAKE) begin : g_both
    tmc_axi_port_lookup u_lookup_new (
      .i_line      (i_new_line),
      .i_sc        (new_req.sc),
      .i_addr      (new_req.req.addr),
      .i_wq_line   (i_wq_line),
      .i_wq_pending(i_wq_pending),
      .i_bank_open (i_bank_open),
      .i_bank_row  (i_bank_row),
      .o_wq_hit    (new_req.req.wq_hit),
      .o_wq_idx    (new_req.req.wq_idx),
      .o_row_hit   (new_req.req.row_hit)
    );

    tmc_axi_port_lookup u_lookup_held (
      .i_line      (offer_r.req.line),
      .i_sc        (offer_r.sc),
      .i_addr      (offer_r.req.addr),
      .i_wq_line   (i_wq_line),
      .i_wq_pending(i_wq_pending),
      .i_bank_open (i_bank_open),
      .i_bank_row  (i_bank_row),
      .o_wq_hit    (held_req.req.wq_hit),
      .o_wq_idx    (held_req.req.wq_idx),
      .o_row_hit   (held_req.req.row_hit)
    );

    always_ff @(posedge clk) begin
      offer_r <= i_take_new ? new_req : held_req;
    end
  end else begin : g_one
    tmc_line_req_t                next_req;
    tmc_line_req_t                next_looked;
    logic                         next_wq_hit;
    logic          [WQ_IDX_W-1:0] next_wq_idx;
    logic                         next_row_hit;

    // the lookup fields are filled in after the choice
    assign new_req.req.wq_hit   = 1'b0;
    assign new_req.req.wq_idx   = '0;
    assign new_req.req.row_hit  = 1'b0;
    assign held_req.req.wq_hit  = 1'b0;
    assign held_req.req.wq_idx  = '0;
    assign held_req.req.row_hit = 1'b0;
    assign next_req             = i_take_new ? new_req : held_req;

    always_comb begin
      next_looked             = next_req;
      next_looked.req.wq_hit  = next_wq_hit;
      next_looked.req.wq_idx  = next_wq_idx;
      next_looked.req.row_hit = next_row_hit;
    end

    tmc_axi_port_lookup u_lookup (
      .i_line      (next_req.req.line),
      .i_sc        (next_req.sc),
      .i_addr      (next_req.req.addr),
      .i_wq_line   (i_wq_line),
      .i_wq_pending(i_wq_pending),
      .i_bank_open (i_bank_open),
      .i_bank_row  (i_bank_row),
      .o_wq_hit    (next_wq_hit),
      .o_wq_idx    (next_wq_idx),
      .o_row_hit   (next_row_hit)
    );

    always_ff @(posedge clk) begin
      offer_r <= next_looked;
    end
  end

  assign o_req = offer_r;

endmodule
