// Reorder buffer: one line bank per subchannel, per-ID in-order R bursts. Each port keeps its
// outstanding bursts and the slots allocated to them, picks a burst whose lines can flow, and
// sends it whole. The banks hold the returned lines, and each bank's read port is shared by the
// ports round-robin.
module tmc_rob
  import tmc_pkg::*;
  import tmc_rob_pkg::*;
#(
  parameter int ID_W = 8
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  // No setting applies to the reorder buffer, so i_cfg is left unused.
  // verilator lint_off UNUSEDSIGNAL
  input  tmc_cfg_t                                     i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  // read burst descriptors, per port in AR order
  input  logic         [NUM_PORTS-1:0]                 i_ar_desc_valid,
  output logic         [NUM_PORTS-1:0]                 o_ar_desc_ready,
  input  logic         [NUM_PORTS-1:0][      ID_W-1:0] i_ar_desc_id,
  input  tmc_ar_desc_t [NUM_PORTS-1:0]                 i_ar_desc,
  // slot allocation
  output logic         [   NUM_SC-1:0]                 o_slot_avail,
  output logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] o_slot,
  output logic         [NUM_PORTS-1:0][    NUM_SC-1:0] o_quota_ok,
  input  logic         [   NUM_SC-1:0]                 i_alloc,
  input  logic         [   NUM_SC-1:0][    PORT_W-1:0] i_alloc_port,
  // DRAM returns, hinted one cycle ahead
  input  logic         [   NUM_SC-1:0]                 i_hint_valid,
  input  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] i_hint_slot,
  input  logic         [   NUM_SC-1:0]                 i_ret_valid,
  input  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] i_ret_slot,
  input  logic         [   NUM_SC-1:0][    LINE_W-1:0] i_ret_data,
  input  logic         [   NUM_SC-1:0]                 i_ret_err,
  // forwarded lines
  input  logic         [   NUM_SC-1:0]                 i_fwd_valid,
  input  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] i_fwd_slot,
  input  logic         [   NUM_SC-1:0][    LINE_W-1:0] i_fwd_data,
  output logic         [   NUM_SC-1:0]                 o_fwd_credit,
  // error completions without data
  input  logic         [   NUM_SC-1:0]                 i_err_valid,
  input  logic         [   NUM_SC-1:0][ ROB_IDX_W-1:0] i_err_slot,
  output logic         [   NUM_SC-1:0]                 o_err_ready,
  // R
  output logic         [NUM_PORTS-1:0]                 o_rvalid,
  input  logic         [NUM_PORTS-1:0]                 i_rready,
  output logic         [NUM_PORTS-1:0][      ID_W-1:0] o_rid,
  output logic         [NUM_PORTS-1:0][AXI_DATA_W-1:0] o_rdata,
  output logic         [NUM_PORTS-1:0][           1:0] o_rresp,
  output logic         [NUM_PORTS-1:0]                 o_rlast
);

  // bank side
  tmc_rob_meta_t  [   NUM_SC-1:0]                                 alloc_meta;
  tmc_rob_meta_t  [   NUM_SC-1:0]                                 hint_meta;
  tmc_rob_meta_t  [   NUM_SC-1:0]                                 wr_meta;
  logic           [   NUM_SC-1:0]                                 wr_valid;
  logic           [   NUM_SC-1:0][  NUM_PORTS-1:0]                bank_quota_ok;
  logic           [   NUM_SC-1:0][  NUM_PORTS-1:0]                bank_free;
  logic           [   NUM_SC-1:0][  NUM_PORTS-1:0][ROB_IDX_W-1:0] bank_free_slot;
  logic           [   NUM_SC-1:0][  ROB_DEPTH-1:0]                present;
  logic           [   NUM_SC-1:0]                                 rd_valid;
  logic           [   NUM_SC-1:0][  ROB_IDX_W-1:0]                rd_slot;
  logic           [   NUM_SC-1:0][     LINE_W-1:0]                rd_data;
  logic           [   NUM_SC-1:0]                                 rd_err;
  logic           [   NUM_SC-1:0][  NUM_PORTS-1:0]                rd_grant;
  logic           [   NUM_SC-1:0][     PORT_W-1:0]                rd_rr_r;
  logic           [   NUM_SC-1:0][     PORT_W-1:0]                rd_rr_nxt;

  // port side
  logic           [NUM_PORTS-1:0][     NUM_SC-1:0]                port_alloc;
  logic           [NUM_PORTS-1:0][BURST_IDX_W-1:0]                alloc_burst;
  logic           [NUM_PORTS-1:0]                                 alloc_first;
  logic           [NUM_PORTS-1:0]                                 ring_ok;
  logic           [NUM_PORTS-1:0][     NUM_SC-1:0]                first_done;
  logic           [NUM_PORTS-1:0][     NUM_SC-1:0]                hint_first;
  logic           [   NUM_SC-1:0][BURST_IDX_W-1:0]                wr_burst;
  logic           [   NUM_SC-1:0][BURST_IDX_W-1:0]                hint_burst;
  logic           [NUM_PORTS-1:0]                                 rd_req;
  tmc_rob_loc_t   [NUM_PORTS-1:0]                                 rd_loc;
  logic           [NUM_PORTS-1:0]                                 port_grant;
  logic           [NUM_PORTS-1:0]                                 fetch_ok;
  logic           [NUM_PORTS-1:0]                                 fetch_valid;
  tmc_rob_fetch_t [NUM_PORTS-1:0]                                 fetch;
  logic           [NUM_PORTS-1:0]                                 start_valid;
  logic           [NUM_PORTS-1:0]                                 start_ready;
  tmc_rob_start_t [NUM_PORTS-1:0]                                 start;
  logic           [NUM_PORTS-1:0][       ID_W-1:0]                start_id;
  logic           [NUM_PORTS-1:0]                                 retire;
  logic           [NUM_PORTS-1:0][BURST_IDX_W-1:0]                retire_burst;
  logic           [NUM_PORTS-1:0]                                 free;
  tmc_rob_loc_t   [NUM_PORTS-1:0]                                 free_loc;

  // allocation and line events routed by owner
  always_comb begin
    for (int b = 0; b < NUM_SC; b++) begin
      alloc_meta[b].port  = i_alloc_port[b];
      alloc_meta[b].burst = alloc_burst[i_alloc_port[b]];
      alloc_meta[b].first = alloc_first[i_alloc_port[b]];
      wr_burst[b]         = wr_meta[b].burst;
      hint_burst[b]       = hint_meta[b].burst;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_SC; b++) begin
        port_alloc[p][b]     = i_alloc[b] && (i_alloc_port[b] == PORT_W'(p));
        first_done[p][b]     = wr_valid[b] && wr_meta[b].first && (wr_meta[b].port == PORT_W'(p));
        hint_first[p][b]     = hint_meta[b].first && (hint_meta[b].port == PORT_W'(p));
        bank_free[b][p]      = free[p] && (free_loc[p].bank == SC_W'(b));
        bank_free_slot[b][p] = free_loc[p].slot;
        o_quota_ok[p][b]     = bank_quota_ok[b][p] && ring_ok[p];
      end
    end
  end

  // bank read arbitration, round-robin over the ports
  always_comb begin
    for (int b = 0; b < NUM_SC; b++) begin
      rd_valid[b]  = 1'b0;
      rd_slot[b]   = '0;
      rd_grant[b]  = '0;
      rd_rr_nxt[b] = rd_rr_r[b];
      for (int i = 0; i < NUM_PORTS; i++) begin
        automatic logic [PORT_W-1:0] p = rd_rr_r[b] + PORT_W'(i);
        if (!rd_valid[b] && rd_req[p] && (rd_loc[p].bank == SC_W'(b))) begin
          rd_valid[b]    = 1'b1;
          rd_slot[b]     = rd_loc[p].slot;
          rd_grant[b][p] = 1'b1;
          rd_rr_nxt[b]   = p + 1'b1;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_grant[p] = rd_grant[rd_loc[p].bank][p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_rr_r <= '0;
    end else begin
      rd_rr_r <= rd_rr_nxt;
    end
  end

  for (genvar b = 0; b < NUM_SC; b++) begin : g_bank
    tmc_rob_bank u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .o_slot_avail(o_slot_avail[b]),
      .o_slot      (o_slot[b]),
      .o_quota_ok  (bank_quota_ok[b]),
      .i_alloc     (i_alloc[b]),
      .i_alloc_meta(alloc_meta[b]),
      .i_free      (bank_free[b]),
      .i_free_slot (bank_free_slot[b]),
      .i_hint_valid(i_hint_valid[b]),
      .i_hint_slot (i_hint_slot[b]),
      .o_hint_meta (hint_meta[b]),
      .i_ret_valid (i_ret_valid[b]),
      .i_ret_slot  (i_ret_slot[b]),
      .i_ret_data  (i_ret_data[b]),
      .i_ret_err   (i_ret_err[b]),
      .i_fwd_valid (i_fwd_valid[b]),
      .i_fwd_slot  (i_fwd_slot[b]),
      .i_fwd_data  (i_fwd_data[b]),
      .o_fwd_credit(o_fwd_credit[b]),
      .i_err_valid (i_err_valid[b]),
      .i_err_slot  (i_err_slot[b]),
      .o_err_ready (o_err_ready[b]),
      .o_wr_valid  (wr_valid[b]),
      .o_wr_meta   (wr_meta[b]),
      .o_present   (present[b]),
      .i_rd_valid  (rd_valid[b]),
      .i_rd_slot   (rd_slot[b]),
      .o_rd_data   (rd_data[b]),
      .o_rd_err    (rd_err[b])
    );
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tmc_rob_fetch #(
      .ID_W(ID_W)
    ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_desc_valid  (i_ar_desc_valid[p]),
      .o_desc_ready  (o_ar_desc_ready[p]),
      .i_desc_id     (i_ar_desc_id[p]),
      .i_desc        (i_ar_desc[p]),
      .i_alloc       (port_alloc[p]),
      .i_alloc_slot  (o_slot),
      .o_alloc_burst (alloc_burst[p]),
      .o_alloc_first (alloc_first[p]),
      .o_ring_ok     (ring_ok[p]),
      .i_present     (present),
      .i_first_done  (first_done[p]),
      .i_first_burst (wr_burst),
      .i_hint_valid  (i_hint_valid),
      .i_hint_slot   (i_hint_slot),
      .i_hint_first  (hint_first[p]),
      .i_hint_burst  (hint_burst),
      .o_rd_req      (rd_req[p]),
      .o_rd_loc      (rd_loc[p]),
      .i_rd_grant    (port_grant[p]),
      .i_fetch_ok    (fetch_ok[p]),
      .o_fetch_valid (fetch_valid[p]),
      .o_fetch       (fetch[p]),
      .i_start_ready (start_ready[p]),
      .o_start_valid (start_valid[p]),
      .o_start       (start[p]),
      .o_start_id    (start_id[p]),
      .i_retire      (retire[p]),
      .i_retire_burst(retire_burst[p])
    );

    tmc_rob_beat #(
      .ID_W(ID_W)
    ) u_beat (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_start_valid (start_valid[p]),
      .o_start_ready (start_ready[p]),
      .i_start       (start[p]),
      .i_start_id    (start_id[p]),
      .i_fetch_valid (fetch_valid[p]),
      .i_fetch       (fetch[p]),
      .o_fetch_ok    (fetch_ok[p]),
      .i_rd_data     (rd_data),
      .i_rd_err      (rd_err),
      .i_ret_data    (i_ret_data),
      .i_ret_err     (i_ret_err),
      .o_free        (free[p]),
      .o_free_loc    (free_loc[p]),
      .o_retire      (retire[p]),
      .o_retire_burst(retire_burst[p]),
      .o_rvalid      (o_rvalid[p]),
      .i_rready      (i_rready[p]),
      .o_rid         (o_rid[p]),
      .o_rdata       (o_rdata[p]),
      .o_rresp       (o_rresp[p]),
      .o_rlast       (o_rlast[p])
    );
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_SC; b++) begin : g_bank_check
    a_alloc_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
      i_alloc[b] |-> o_slot_avail[b] && o_quota_ok[i_alloc_port[b]][b])
    else $error("slot allocated without an offer or over quota");

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant[b]))
    else $error("two ports granted one bank read");
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_one_alloc_per_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_alloc[p]))
    else $error("one port allocated in both banks in a cycle");

    a_rready_known :
    assert property (@(posedge clk) disable iff (!rst_n) o_rvalid[p] |-> !$isunknown(i_rready[p]))
    else $error("R ready unknown");
  end
`endif

endmodule
