// Read side of a host port: AR queue, burst descriptors and the line split.
// The burst at the head of the AR queue pushes its descriptor to the reorder buffer first and
// then hands one line per cycle to the offer register, in address order (WRAP wraps inside its
// container). The offer register holds the mapped line with its lookups and redoes the lookups
// every cycle until the arbiter grants it. An error burst only pushes its descriptor.
module tmc_axi_port_rd
  import tmc_pkg::*;
  import tmc_frontend_pkg::*;
#(
  parameter int                ID_W     = 8,
  parameter logic [PORT_W-1:0] PORT     = '0,
  parameter int                AR_DEPTH = 2
) (
  input  logic                                                           clk,
  input  logic                                                           rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // only the port enables, address map, QoS table and capacity are used here
  input  tmc_cfg_t                                                       i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // AR
  input  logic                                                           i_arvalid,
  output logic                                                           o_arready,
  input  logic          [      ID_W-1:0]                                 i_arid,
  input  logic          [AXI_ADDR_W-1:0]                                 i_araddr,
  input  logic          [           7:0]                                 i_arlen,
  input  logic          [           2:0]                                 i_arsize,
  input  logic          [           1:0]                                 i_arburst,
  input  logic          [           3:0]                                 i_arqos,
  // descriptors
  output logic                                                           o_ar_desc_valid,
  input  logic                                                           i_ar_desc_ready,
  output logic          [      ID_W-1:0]                                 o_ar_desc_id,
  output tmc_ar_desc_t                                                   o_ar_desc,
  // line requests
  output logic                                                           o_rd_req_valid,
  input  logic                                                           i_rd_req_grant,
  output tmc_line_req_t                                                  o_rd_req,
  // lookup state
  input  logic          [    NUM_SC-1:0][ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] i_wq_line,
  input  logic          [    NUM_SC-1:0][ WQ_DEPTH-1:0]                  i_wq_pending,
  input  logic          [    NUM_SC-1:0][NUM_BANKS-1:0]                  i_bank_open,
  input  logic          [    NUM_SC-1:0][NUM_BANKS-1:0][      ROW_W-1:0] i_bank_row
);

  typedef struct packed {
    logic [ID_W-1:0] id;
    tmc_burst_t      burst;
  } ar_entry_t;

  localparam int AR_CNT_W = $clog2(AR_DEPTH + 1);

  ar_entry_t                       ar_in;
  ar_entry_t                       head;
  logic                            ar_push;
  logic                            ar_pop;
  logic                            ar_full;
  logic                            ar_empty;
  logic          [   AR_CNT_W-1:0] ar_count;
  logic                            head_valid;
  tmc_axi_resp_e                   head_resp;
  logic                            head_err;

  logic                            desc_sent_r;
  logic                            desc_fire;
  logic                            desc_done;

  logic                            split_first_r;
  logic          [LINE_ADDR_W-1:0] split_line_r;
  logic          [     SPAN_W-1:0] split_left_r;
  logic          [LINE_ADDR_W-1:0] cur_line;
  logic          [LINE_ADDR_W-1:0] next_line;
  logic          [LINE_ADDR_W-1:0] wrap_keep;
  logic          [     SPAN_W-1:0] lines_left;
  logic                            split_valid;
  logic                            split_take;
  logic                            split_last;

  logic                            offer_valid_r;
  tmc_line_req_t                   offer_r;
  logic                            offer_hold;

  // AR queue
  assign o_arready = rst_n && i_cfg.port_en[PORT] && !ar_full;
  assign ar_push = i_arvalid && o_arready;
  assign ar_in.id = i_arid;
  assign ar_in.burst = decode_burst(
    i_araddr, i_arlen, i_arsize, i_arburst, i_cfg.qos_class[i_arqos], i_cfg.capacity_lines
  );

  tmc_fifo #(
    .WIDTH($bits(ar_entry_t)),
    .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_push (ar_push),
    .i_data (ar_in),
    .o_full (ar_full),
    .i_pop  (ar_pop),
    .o_data (head),
    .o_empty(ar_empty),
    .o_count(ar_count)
  );

  assign head_valid = !ar_empty;
  assign head_resp = head.burst.resp;
  assign head_err = head_resp != AXI_RESP_OKAY;

  // descriptor
  assign o_ar_desc_valid = head_valid && !desc_sent_r;
  assign o_ar_desc_id = head.id;
  assign o_ar_desc.addr = head.burst.addr[11:0];
  assign o_ar_desc.len = head.burst.len;
  assign o_ar_desc.size = head.burst.size;
  assign o_ar_desc.burst = head.burst.burst;
  assign o_ar_desc.nlines = head_err ? '0 : BLINES_W'(head.burst.span) + 1'b1;
  assign o_ar_desc.resp = head_resp;

  assign desc_fire = o_ar_desc_valid && i_ar_desc_ready;
  assign desc_done = desc_sent_r || desc_fire;

  // line split
  assign cur_line = split_first_r ? head.burst.addr[AXI_ADDR_W-1:LINE_OFF_W] : split_line_r;
  assign lines_left = split_first_r ? head.burst.span : split_left_r;
  assign wrap_keep  = (head.burst.burst == AXI_BURST_WRAP) ?
      ~LINE_ADDR_W'(head.burst.wrap_lines) : '0;
  assign next_line = (cur_line & wrap_keep) | ((cur_line + 1'b1) & ~wrap_keep);

  assign offer_hold = offer_valid_r && !i_rd_req_grant;
  assign split_valid = head_valid && desc_done && !head_err;
  assign split_take = split_valid && !offer_hold;
  assign split_last = lines_left == '0;
  assign ar_pop = (head_valid && head_err && desc_fire) || (split_take && split_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_sent_r   <= 1'b0;
      split_first_r <= 1'b1;
    end else begin
      desc_sent_r <= !ar_pop && desc_done;
      if (split_take) begin
        split_first_r <= split_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (split_take) begin
      split_line_r <= next_line;
      split_left_r <= lines_left - 1'b1;
    end
  end

  // Map and lookups, redone every cycle while the offer waits. The read grant comes from the
  // arbiter's registers, so the held or new line is chosen before its single lookup.
  tmc_axi_port_stage #(
    .PORT     (PORT),
    .LATE_TAKE(1'b0)
  ) u_stage (
    .clk         (clk),
    .i_amap      (i_cfg.amap),
    .i_take_new  (!offer_hold),
    .i_new_line  (cur_line),
    .i_new_qos   (head.burst.qos),
    .i_wq_line   (i_wq_line),
    .i_wq_pending(i_wq_pending),
    .i_bank_open (i_bank_open),
    .i_bank_row  (i_bank_row),
    .o_req       (offer_r)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_r <= 1'b0;
    end else begin
      offer_valid_r <= offer_hold || split_take;
    end
  end

  assign o_rd_req_valid = offer_valid_r;
  assign o_rd_req       = offer_r;

`ifndef SYNTHESIS
  logic [31:0] desc_lines_q;
  logic [31:0] granted_lines_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_lines_q    <= '0;
      granted_lines_q <= '0;
    end else begin
      desc_lines_q    <= desc_lines_q + (desc_fire ? 32'(o_ar_desc.nlines) : '0);
      granted_lines_q <= granted_lines_q + 32'(o_rd_req_valid && i_rd_req_grant);
    end
  end

  a_reset_no_arready :
  assert property (@(posedge clk) !rst_n |-> !o_arready)
  else $error("AR ready in reset");
  a_disabled_no_arready :
  assert property (@(posedge clk) disable iff (!rst_n) !i_cfg.port_en[PORT] |-> !o_arready)
  else $error("AR ready while the port is disabled");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_arvalid && !o_arready |=> i_arvalid)
  else $error("AR valid dropped before ready");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) i_arvalid && !o_arready |=> $stable(
    {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arqos}
  ))
  else $error("AR payload changed before ready");
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_ar_desc_valid && !i_ar_desc_ready |=> o_ar_desc_valid && $stable(
    {o_ar_desc_id, o_ar_desc}
  ))
  else $error("descriptor changed before ready");
  // the lookup fields are refreshed while the request waits, the rest is held
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_rd_req_valid && !i_rd_req_grant |=> o_rd_req_valid
        && $stable(
    {o_rd_req.sc, o_rd_req.req.line, o_rd_req.req.addr, o_rd_req.req.qos}
  ))
  else $error("read request changed before grant");
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_req_grant |-> o_rd_req_valid)
  else $error("read grant without request");
  // every requested line belongs to a burst the reorder buffer already knows
  a_line_after_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_rd_req_valid |-> granted_lines_q < desc_lines_q)
  else $error("read line requested ahead of its descriptor");
  a_split_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !split_first_r |-> split_left_r < head.burst.span + 1'b1)
  else $error("split ran past its burst");
  a_ar_count :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count <= AR_CNT_W'(AR_DEPTH))
  else $error("AR queue count out of range");
`endif

endmodule
