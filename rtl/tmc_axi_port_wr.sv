// Write side of a host port: AW queue, W line assembly, write line requests and B.
// W beats go straight into the tail of a two-entry line queue, and a line is closed when the next
// beat falls into another line or the burst ends. The first piece of a WRAP that comes back to its
// first line waits in a park buffer for the last beats. The head line is offered with lookups that are
// redone until it is granted, and B follows the grant of a burst's last line. An error burst
// drops its beats and queues a marker that only releases its B.
module tmc_axi_port_wr
  import tmc_pkg::*;
  import tmc_frontend_pkg::*;
#(
  parameter int                ID_W     = 8,
  parameter logic [PORT_W-1:0] PORT     = '0,
  parameter int                AW_DEPTH = 2,
  parameter int                B_DEPTH  = 4
) (
  input  logic                                                           clk,
  input  logic                                                           rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // only the port enables, address map, QoS table and capacity are used here
  input  tmc_cfg_t                                                       i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // AW
  input  logic                                                           i_awvalid,
  output logic                                                           o_awready,
  input  logic          [      ID_W-1:0]                                 i_awid,
  input  logic          [AXI_ADDR_W-1:0]                                 i_awaddr,
  input  logic          [           7:0]                                 i_awlen,
  input  logic          [           2:0]                                 i_awsize,
  input  logic          [           1:0]                                 i_awburst,
  input  logic          [           3:0]                                 i_awqos,
  // W
  input  logic                                                           i_wvalid,
  output logic                                                           o_wready,
  input  logic          [AXI_DATA_W-1:0]                                 i_wdata,
  input  logic          [AXI_STRB_W-1:0]                                 i_wstrb,
  input  logic                                                           i_wlast,
  // B
  output logic                                                           o_bvalid,
  input  logic                                                           i_bready,
  output logic          [      ID_W-1:0]                                 o_bid,
  output logic          [           1:0]                                 o_bresp,
  // line requests
  output logic                                                           o_wr_req_valid,
  input  logic                                                           i_wr_req_grant,
  output tmc_line_req_t                                                  o_wr_req,
  output logic          [    LINE_W-1:0]                                 o_wr_data,
  output logic          [    MASK_W-1:0]                                 o_wr_mask,
  // lookup state
  input  logic          [    NUM_SC-1:0][ WQ_DEPTH-1:0][LINE_ADDR_W-1:0] i_wq_line,
  input  logic          [    NUM_SC-1:0][ WQ_DEPTH-1:0]                  i_wq_pending,
  input  logic          [    NUM_SC-1:0][NUM_BANKS-1:0]                  i_bank_open,
  input  logic          [    NUM_SC-1:0][NUM_BANKS-1:0][      ROW_W-1:0] i_bank_row
);

  typedef struct packed {
    logic [ID_W-1:0] id;
    tmc_burst_t      burst;
  } aw_entry_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    tmc_axi_resp_e   resp;
  } b_entry_t;

  localparam int LINE_ENTRIES = 2;
  localparam int AW_CNT_W = $clog2(AW_DEPTH + 1);
  localparam int B_CNT_W = $clog2(B_DEPTH + 1);
  localparam int HALF_BYTES = AXI_STRB_W;

  aw_entry_t                                      aw_in;
  aw_entry_t                                      head;
  logic                                           aw_push;
  logic                                           aw_pop;
  logic                                           aw_full;
  logic                                           aw_empty;
  logic            [    AW_CNT_W-1:0]             aw_count;
  logic                                           head_valid;
  tmc_axi_resp_e                                  head_resp;
  logic                                           head_err;

  logic                                           beat_first_r;
  logic            [  AXI_ADDR_W-1:0]             beat_addr_r;
  logic            [             7:0]             beat_left_r;
  logic            [  AXI_ADDR_W-1:0]             cur_addr;
  logic            [  AXI_ADDR_W-1:0]             incr_addr;
  logic            [  AXI_ADDR_W-1:0]             wrap_addr;
  logic            [  AXI_ADDR_W-1:0]             next_addr;
  logic            [             7:0]             beats_left;
  logic                                           beat_last;
  logic            [  LINE_OFF_W-1:0]             bytes_m1;
  logic            [      LANE_W-1:0]             lane_hi;
  logic            [  HALF_BYTES-1:0]             lane_active;
  logic            [  HALF_BYTES-1:0]             beat_strb;
  logic            [      MASK_W-1:0]             beat_be;
  logic                                           beat_fire;
  logic                                           line_end;

  logic                                           wrap_back;
  logic                                           start_line_hit;
  logic                                           park_fill;
  logic                                           park_merge;
  logic                                           park_open_r;
  logic                                           park_valid_r;
  logic            [      LINE_W-1:0]             park_data_r;
  logic            [      MASK_W-1:0]             park_mask_r;
  logic            [      MASK_W-1:0]             merge_be;

  logic            [LINE_ENTRIES-1:0][LINE_W-1:0] data_r;
  logic            [LINE_ENTRIES-1:0][MASK_W-1:0] mask_r;
  tmc_wline_meta_t [LINE_ENTRIES-1:0]             meta_r;
  logic            [LINE_ENTRIES-1:0][  ID_W-1:0] id_r;
  logic                                           tail_r;
  logic                                           head_idx_r;
  logic            [             1:0]             count_r;
  logic                                           line_push;
  tmc_wline_meta_t                                push_meta;
  tmc_wline_meta_t                                offer_meta;
  logic                                           retire;

  logic            [ LINE_ADDR_W-1:0]             second_line;
  logic            [       QOS_W-1:0]             second_qos;
  tmc_line_req_t                                  offer_r;

  b_entry_t                                       b_in;
  b_entry_t                                       b_head;
  logic                                           b_push;
  logic                                           b_full;
  logic                                           b_empty;
  logic            [     B_CNT_W-1:0]             b_count;

  // AW queue
  assign o_awready = rst_n && i_cfg.port_en[PORT] && !aw_full;
  assign aw_push = i_awvalid && o_awready;
  assign aw_in.id = i_awid;
  assign aw_in.burst = decode_burst(
    i_awaddr, i_awlen, i_awsize, i_awburst, i_cfg.qos_class[i_awqos], i_cfg.capacity_lines
  );

  tmc_fifo #(
    .WIDTH($bits(aw_entry_t)),
    .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_push (aw_push),
    .i_data (aw_in),
    .o_full (aw_full),
    .i_pop  (aw_pop),
    .o_data (head),
    .o_empty(aw_empty),
    .o_count(aw_count)
  );

  assign head_valid = !aw_empty;
  assign head_resp = head.burst.resp;
  assign head_err = head_resp != AXI_RESP_OKAY;

  // Beats of an accepted burst are taken even while the port is disabled, so that the port
  // stops at a burst boundary.
  assign o_wready = rst_n && head_valid && (count_r != 2'(LINE_ENTRIES));
  assign beat_fire = i_wvalid && o_wready;

  // beat address
  assign cur_addr = beat_first_r ? head.burst.addr : beat_addr_r;
  assign beats_left = beat_first_r ? head.burst.len : beat_left_r;
  assign beat_last = beats_left == '0;
  assign bytes_m1 = LINE_OFF_W'((7'd1 << head.burst.size) - 7'd1);
  assign incr_addr = (cur_addr & ~AXI_ADDR_W'(bytes_m1)) + AXI_ADDR_W'(bytes_m1) + 1'b1;
  assign wrap_addr = {
    cur_addr[AXI_ADDR_W-1:WRAP_BYTES_W],
    (cur_addr[WRAP_BYTES_W-1:0] & ~head.burst.wrap_bytes)
        | ((cur_addr[WRAP_BYTES_W-1:0] + WRAP_BYTES_W'(bytes_m1) + 1'b1) & head.burst.wrap_bytes)
  };
  assign next_addr = (head.burst.burst == AXI_BURST_WRAP) ? wrap_addr : incr_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_first_r <= 1'b1;
    end else if (beat_fire) begin
      beat_first_r <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      beat_addr_r <= next_addr;
      beat_left_r <= beats_left - 1'b1;
    end
  end

  assign aw_pop = beat_fire && beat_last;

  // active byte lanes, the first beat of an unaligned burst starts at its address
  assign lane_hi = cur_addr[LANE_W-1:0] | bytes_m1[LANE_W-1:0];

  assign lane_active = ({HALF_BYTES{1'b1}} << cur_addr[LANE_W-1:0])
      & ({HALF_BYTES{1'b1}} >> ~lane_hi);

  assign beat_strb = head_err ? '0 : i_wstrb & lane_active;
  assign beat_be = cur_addr[LANE_W] ? {beat_strb, HALF_BYTES'(0)} : {HALF_BYTES'(0), beat_strb};

  // a WRAP inside one line only ends with the burst
  assign line_end = beat_last
      || (!(head.burst.burst == AXI_BURST_WRAP && head.burst.wrap_in_line)
          && ((cur_addr[LINE_OFF_W-1:0] | bytes_m1) == '1));
  assign line_push = beat_fire && (head_err ? beat_last : line_end && !park_fill);

  // A WRAP over several lines that starts inside a line comes back to that line with its last
  // beats. The first piece is parked and joins the last one, so that the line is inserted once
  // and no read or WR can see half of it.
  assign wrap_back = !head_err && head.burst.burst == AXI_BURST_WRAP && !head.burst.wrap_in_line
      && head.burst.addr[LINE_OFF_W-1:0] != '0;
  assign start_line_hit = cur_addr[AXI_ADDR_W-1:LINE_OFF_W]
      == head.burst.addr[AXI_ADDR_W-1:LINE_OFF_W];
  assign park_fill = wrap_back && (beat_first_r || park_open_r);
  assign park_merge = park_valid_r && start_line_hit;
  assign merge_be = park_merge ? park_mask_r : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_open_r  <= 1'b0;
      park_valid_r <= 1'b0;
      park_mask_r  <= '0;
    end else if (beat_fire) begin
      if (park_fill) begin
        park_open_r  <= !line_end;
        park_valid_r <= line_end;
        park_mask_r  <= park_mask_r | beat_be;
      end else if (park_merge) begin
        park_valid_r <= 1'b0;
        park_mask_r  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && park_fill) begin
      for (int b = 0; b < MASK_W; b++) begin
        if (beat_be[b]) begin
          park_data_r[8*b+:8] <= i_wdata[8*(b%HALF_BYTES)+:8];
        end
      end
    end
  end

  // a line with no byte enabled is dropped like an error burst, it only carries B
  assign push_meta.marker = head_err || ((mask_r[tail_r] | beat_be | merge_be) == '0);
  assign push_meta.last = beat_last;
  assign push_meta.resp = head_resp;
  assign push_meta.qos = head.burst.qos;
  assign push_meta.line = cur_addr[AXI_ADDR_W-1:LINE_OFF_W];

  // line queue
  assign offer_meta = meta_r[head_idx_r];
  assign o_wr_req_valid = (count_r != '0) && !offer_meta.marker && !(offer_meta.last && b_full);
  assign retire = (count_r != '0) && (offer_meta.marker ? !(offer_meta.last && b_full)
                                                        : o_wr_req_valid && i_wr_req_grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_r     <= 1'b0;
      head_idx_r <= 1'b0;
      count_r    <= '0;
      mask_r     <= '0;
    end else begin
      if (beat_fire && !park_fill) begin
        mask_r[tail_r] <= mask_r[tail_r] | beat_be | merge_be;
      end
      if (retire) begin
        mask_r[head_idx_r] <= '0;
        head_idx_r         <= !head_idx_r;
      end
      if (line_push) begin
        tail_r <= !tail_r;
      end
      count_r <= count_r + 2'(line_push) - 2'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && !park_fill) begin
      for (int b = 0; b < MASK_W; b++) begin
        if (beat_be[b]) begin
          data_r[tail_r][8*b+:8] <= i_wdata[8*(b%HALF_BYTES)+:8];
        end else if (merge_be[b]) begin
          data_r[tail_r][8*b+:8] <= park_data_r[8*b+:8];
        end
      end
    end
    if (line_push) begin
      meta_r[tail_r] <= push_meta;
      id_r[tail_r]   <= head.id;
    end
  end

  assign o_wr_data   = data_r[head_idx_r];
  assign o_wr_mask   = mask_r[head_idx_r];

  // map and lookups of the line that heads the queue in the next cycle
  assign second_line = (count_r == 2'(LINE_ENTRIES)) ? meta_r[!head_idx_r].line : push_meta.line;
  assign second_qos  = (count_r == 2'(LINE_ENTRIES)) ? meta_r[!head_idx_r].qos : push_meta.qos;

  tmc_axi_port_stage #(
    .PORT(PORT)
  ) u_stage (
    .clk         (clk),
    .i_amap      (i_cfg.amap),
    .i_take_new  ((count_r == '0) || retire),
    .i_new_line  (second_line),
    .i_new_qos   (second_qos),
    .i_wq_line   (i_wq_line),
    .i_wq_pending(i_wq_pending),
    .i_bank_open (i_bank_open),
    .i_bank_row  (i_bank_row),
    .o_req       (offer_r)
  );

  assign o_wr_req  = offer_r;

  // B in AW order
  assign b_push    = retire && offer_meta.last;
  assign b_in.id   = id_r[head_idx_r];
  assign b_in.resp = offer_meta.resp;

  tmc_fifo #(
    .WIDTH($bits(b_entry_t)),
    .DEPTH(B_DEPTH)
  ) u_b_fifo (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_push (b_push),
    .i_data (b_in),
    .o_full (b_full),
    .i_pop  (o_bvalid && i_bready),
    .o_data (b_head),
    .o_empty(b_empty),
    .o_count(b_count)
  );

  assign o_bvalid = rst_n && !b_empty;
  assign o_bid    = b_head.id;
  assign o_bresp  = b_head.resp;

`ifndef SYNTHESIS
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  // AW IDs in acceptance order, to check B order
  logic [ORDER_DEPTH-1:0][ID_W-1:0] order_id_q;
  logic [    ORDER_W-1:0]           order_wr_q;
  logic [    ORDER_W-1:0]           order_rd_q;
  logic [      ORDER_W:0]           order_cnt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr_q  <= '0;
      order_rd_q  <= '0;
      order_cnt_q <= '0;
    end else begin
      if (aw_push) begin
        order_id_q[order_wr_q] <= i_awid;
        order_wr_q             <= order_wr_q + 1'b1;
      end
      if (o_bvalid && i_bready) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
      order_cnt_q <= order_cnt_q + (ORDER_W + 1)'(aw_push) - (ORDER_W + 1)'(o_bvalid && i_bready);
    end
  end

  a_reset_no_ready :
  assert property (@(posedge clk) !rst_n |-> !o_awready && !o_wready)
  else $error("AW or W ready in reset");
  a_disabled_no_awready :
  assert property (@(posedge clk) disable iff (!rst_n) !i_cfg.port_en[PORT] |-> !o_awready)
  else $error("AW ready while the port is disabled");
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_awvalid && !o_awready |=> i_awvalid)
  else $error("AW valid dropped before ready");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) i_awvalid && !o_awready |=> $stable(
    {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awqos}
  ))
  else $error("AW payload changed before ready");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
    {i_wdata, i_wstrb, i_wlast}
  ))
  else $error("W beat changed before ready");
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> i_wlast == beat_last)
  else $error("WLAST does not match AWLEN");
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
    {o_bid, o_bresp}
  ))
  else $error("B changed before ready");
  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_bvalid |-> order_cnt_q != '0 && o_bid == order_id_q[order_rd_q])
  else $error("B out of AW order");
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_cnt_q < (ORDER_W + 1)'(ORDER_DEPTH))
  else $error("B order checker overflow");
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_wr_req_valid && !i_wr_req_grant |=> o_wr_req_valid
        && $stable(
    {o_wr_req.sc, o_wr_req.req.line, o_wr_req.req.addr, o_wr_req.req.qos, o_wr_data, o_wr_mask}
  ))
  else $error("write request changed before grant");
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_req_grant |-> o_wr_req_valid)
  else $error("write grant without request");
  a_line_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_wr_req_valid |-> o_wr_mask != '0 && offer_meta.resp == AXI_RESP_OKAY)
  else $error("write line with no byte or of an error burst");
  a_offer_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    o_wr_req_valid |-> o_wr_req.req.line == offer_meta.line && o_wr_req.req.qos == offer_meta.qos)
  else $error("offered lookup does not belong to the head line");
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= 2'(LINE_ENTRIES))
  else $error("line queue count out of range");
  a_aw_count :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count <= AW_CNT_W'(AW_DEPTH))
  else $error("AW queue count out of range");
  a_park_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && beat_last |-> !park_fill && (!park_valid_r || park_merge))
  else $error("parked WRAP line not joined by the end of its burst");
  a_b_count :
  assert property (@(posedge clk) disable iff (!rst_n) b_count <= B_CNT_W'(B_DEPTH))
  else $error("B queue count out of range");
`endif

endmodule
